// Repair and fuse interface

module aq_repair
  import aq_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    // Only the channel enables, the bank count, the ECC mode and the fuse timeout are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                                    i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                    i_soft,
    input  logic                                    i_fuse,
    input  logic                                    i_test_start,
    output logic                                    o_busy,
    output logic                                    o_done,
    output rep_err_e                                o_err,
    output logic                                    o_loading,
    input  bank_verdict_t [CHANNELS-1:0][BANKS-1:0] i_verdict,
    output logic          [  BANK_W-1:0]            o_alloc_bank,
    input  bank_alloc_t   [CHANNELS-1:0]            i_alloc,
    output bank_used_t    [CHANNELS-1:0][BANKS-1:0] o_used,
    output logic                                    o_rep_shift,
    output logic                                    o_rep_update,
    output logic          [CHANNELS-1:0]            o_rep_sdo,
    input  logic          [CHANNELS-1:0]            i_rep_sdi,
    output logic                                    o_fuse_req,
    input  logic                                    i_fuse_ack,
    output logic                                    o_fuse_write,
    output logic          [ FUSE_AW-1:0]            o_fuse_addr,
    output logic          [ FUSE_DW-1:0]            o_fuse_wdata,
    input  logic          [ FUSE_DW-1:0]            i_fuse_rdata,
    input  rbus_req_t                               i_rbus,
    output rbus_rsp_t                               o_rbus
);

  localparam int unsigned LINES = CHANNELS * BANKS;
  localparam int unsigned LINE_AW = CH_W + BANK_W;
  localparam int unsigned RECS_W = SPARES * REP_REC_W;
  localparam int unsigned LINE_W = RECS_W + 2 * SPARES;
  localparam int unsigned SPARE_W = 4;

  typedef enum logic [3:0] {
    RS_IDLE     = 4'd0,
    RS_CHECK    = 4'd1,
    RS_DECIDE   = 4'd2,
    RS_M_BANK   = 4'd3,
    RS_M_CHAN   = 4'd4,
    RS_M_READ   = 4'd5,
    RS_M_ENTRY  = 4'd6,
    RS_M_WRITE  = 4'd7,
    RS_FUSE     = 4'd8,
    RS_L_CHAINS = 4'd9,
    RS_CHAIN    = 4'd10,
    RS_FINISH   = 4'd11
  } rep_state_e;

  // Command state
  rep_state_e state_r;
  logic fuse_cmd_r;
  logic merged_r;
  logic [LINES-1:0] fresh_r;
  logic [LINES-1:0] merge_set_r;
  logic [LINES-1:0] merge_scope;
  logic [LINES-1:0] merge_due;
  logic [LINE_AW-1:0] merge_line;
  logic [CHANNELS-1:0] cmd_enable_r;
  logic [BANK_W-1:0] cmd_banks_m1_r;
  logic busy_r;
  logic done_r;
  logic done_flag_r;
  logic loading_r;
  logic load_fail_r;
  logic merge_this;
  logic repairable_here;
  logic start_fuse;
  logic start_chain;

  // Result
  rep_err_e err_r;
  rep_err_e final_err_r;
  logic [7:0] err_ch_r;
  logic [7:0] err_bank_r;
  logic [SPARE_W-1:0] err_spare_r;
  logic [15:0] fuse_words_r;

  // Merge iteration
  logic [CH_W-1:0] ch_r;
  logic [BANK_W-1:0] bank_r;
  logic [SPARE_W-1:0] spare_r;
  bank_alloc_t alloc_r;
  logic [BANK_W-1:0] alloc_bank_r;

  // Verdict check
  logic nc_found_r;
  logic ur_found_r;
  logic [CH_W-1:0] nc_ch_r;
  logic [BANK_W-1:0] nc_bank_r;
  logic [CH_W-1:0] ur_ch_r;
  logic [BANK_W-1:0] ur_bank_r;
  logic [BANKS-1:0] bank_nc;
  logic [BANKS-1:0] bank_ur;
  logic [BANK_W-1:0] first_nc;
  logic [BANK_W-1:0] first_ur;

  // Line buffer and loaded records
  logic [LINES-1:0] line_valid_r;
  rep_rec_t [SPARES-1:0] line_r;
  logic [SPARES-1:0] pend_r;
  logic [SPARES-1:0] damaged_r;
  logic [SPARES-1:0] line_changed;
  logic line_fetch;
  logic [LINE_AW-1:0] fetch_line;
  logic line_store;
  logic [LINE_AW-1:0] store_line;
  logic [CH_W-1:0] store_ch;
  logic [BANK_W-1:0] store_bank;
  logic [CH_W-1:0] fuse_ch;
  logic [BANK_W-1:0] fuse_bank;
  bank_used_t [CHANNELS-1:0][BANKS-1:0] used_r;

  // Merge of one entry
  logic entry_valid;
  logic free_found;
  rep_rec_t [SPARES-1:0] line_merged;
  logic [SPARE_ROW_CNT_W-1:0] line_rows;
  logic [SPARE_COL_CNT_W-1:0] line_cols;

  // Fuse sequencer
  logic fuse_done;
  logic fuse_ram_en;
  logic fuse_ram_we;
  logic [LINE_AW-1:0] fuse_line;
  logic [SPARE_W-1:0] fuse_spare;
  logic fuse_fetch;
  logic fuse_store;
  logic fuse_loaded;
  rep_rec_t fuse_record;
  logic fuse_damaged;
  logic fuse_programmed;
  logic fuse_mismatch;
  logic fuse_timeout;

  // Chain shifter
  logic chain_done;
  logic chain_ram_en;
  logic [LINE_AW-1:0] chain_ram_addr;
  logic chain_miscompare;
  logic [CH_W-1:0] chain_err_ch;
  logic [BANK_W-1:0] chain_err_bank;
  logic [SPARE_W-1:0] chain_err_spare;

  // RAM port
  logic ram_en;
  logic ram_we;
  logic [LINE_AW-1:0] ram_addr;
  logic [LINE_W-1:0] ram_wdata;
  logic [LINE_W-1:0] ram_rdata;
  logic fsm_ram_en;
  logic fsm_ram_we;
  logic [LINE_AW-1:0] fsm_ram_addr;
  rep_rec_t [SPARES-1:0] ram_line;
  logic [SPARES-1:0] ram_pend;
  logic [SPARES-1:0] ram_damaged;

  // Window
  logic [REG_DW-1:0] status;
  logic win_ram;
  logic [LINE_AW-1:0] sel_line;

  assign ram_line = ram_rdata[RECS_W-1:0];
  assign ram_pend = ram_rdata[RECS_W+:SPARES];
  assign ram_damaged = ram_rdata[LINE_W-1-:SPARES];
  assign repairable_here = i_verdict[ch_r][bank_r].complete &&
      (i_verdict[ch_r][bank_r].verdict == VERDICT_REPAIRABLE);
  assign merge_line = {ch_r, bank_r};
  assign merge_this = merge_set_r[merge_line] && repairable_here;

  // Select the lines a command may merge, and those with an allocation not yet merged
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      for (int b = 0; b < BANKS; b++) begin
        merge_scope[c*BANKS+b] = cmd_enable_r[c] && (BANK_W'(b) <= cmd_banks_m1_r);
      end
    end
  end
  assign merge_due = fresh_r & merge_scope;

  // Check the verdicts of one channel
  always_comb begin
    bank_nc  = '0;
    bank_ur  = '0;
    first_nc = '0;
    first_ur = '0;
    for (int b = 0; b < BANKS; b++) begin
      if (cmd_enable_r[ch_r] && (BANK_W'(b) <= cmd_banks_m1_r)) begin
        bank_nc[b] = !i_verdict[ch_r][b].complete ||
            !((i_verdict[ch_r][b].verdict == VERDICT_REPAIRABLE) ||
              (i_verdict[ch_r][b].verdict == VERDICT_UNREPAIRABLE));
        bank_ur[b] = i_verdict[ch_r][b].complete &&
            (i_verdict[ch_r][b].verdict == VERDICT_UNREPAIRABLE);
      end
    end
    for (int b = BANKS - 1; b >= 0; b--) begin
      if (bank_nc[b]) begin
        first_nc = BANK_W'(b);
      end
      if (bank_ur[b]) begin
        first_ur = BANK_W'(b);
      end
    end
  end

  // Merge one allocation entry into the line
  aq_repair_merge u_merge (
      .i_line       (line_r),
      .i_damaged    (damaged_r),
      .i_alloc      (alloc_r),
      .i_spare      (spare_r),
      .o_entry_valid(entry_valid),
      .o_free_found (free_found),
      .o_line       (line_merged),
      .o_rows       (line_rows),
      .o_cols       (line_cols)
  );

  // Mark the records a merge step changes, which the fuses do not hold yet
  always_comb begin
    for (int s = 0; s < SPARES; s++) begin
      line_changed[s] = (line_merged[s] != line_r[s]);
    end
  end

  // Program, read back and load the fuse words
  aq_repair_fuse #(
      .LINE_AW(LINE_AW)
  ) u_fuse (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_start     (start_fuse),
      .i_loading   (loading_r),
      .i_timeout   (i_cfg.fuse_timeout),
      .o_done      (fuse_done),
      .i_line      (line_r),
      .i_pend      (pend_r),
      .o_ram_en    (fuse_ram_en),
      .o_ram_we    (fuse_ram_we),
      .o_line_addr (fuse_line),
      .o_spare     (fuse_spare),
      .o_fetch     (fuse_fetch),
      .o_store     (fuse_store),
      .o_loaded    (fuse_loaded),
      .o_record    (fuse_record),
      .o_damaged   (fuse_damaged),
      .o_programmed(fuse_programmed),
      .o_mismatch  (fuse_mismatch),
      .o_timeout   (fuse_timeout),
      .o_fuse_req  (o_fuse_req),
      .i_fuse_ack  (i_fuse_ack),
      .o_fuse_write(o_fuse_write),
      .o_fuse_addr (o_fuse_addr),
      .o_fuse_wdata(o_fuse_wdata),
      .i_fuse_rdata(i_fuse_rdata)
  );

  // Shift the records into the soft-repair chains and read them back
  aq_repair_chain #(
      .LINES  (LINES),
      .LINE_AW(LINE_AW)
  ) u_chain (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_start           (start_chain),
      .o_done            (chain_done),
      .o_ram_en          (chain_ram_en),
      .o_ram_addr        (chain_ram_addr),
      .i_ram_line        (ram_line),
      .i_line_valid      (line_valid_r),
      .o_shift           (o_rep_shift),
      .o_update          (o_rep_update),
      .o_sdo             (o_rep_sdo),
      .i_sdi             (i_rep_sdi),
      .o_miscompare      (chain_miscompare),
      .o_miscompare_ch   (chain_err_ch),
      .o_miscompare_bank (chain_err_bank),
      .o_miscompare_spare(chain_err_spare)
  );

  // Share the RAM between the command and the window
  always_comb begin
    fsm_ram_en   = 1'b0;
    fsm_ram_we   = 1'b0;
    fsm_ram_addr = {ch_r, bank_r};
    unique case (state_r)
      RS_M_CHAN: fsm_ram_en = merge_this;
      RS_M_WRITE: begin
        fsm_ram_en = merge_this;
        fsm_ram_we = merge_this;
      end
      RS_FUSE: begin
        fsm_ram_en   = fuse_ram_en;
        fsm_ram_we   = fuse_ram_we;
        fsm_ram_addr = fuse_line;
      end
      RS_CHAIN: begin
        fsm_ram_en   = chain_ram_en;
        fsm_ram_addr = chain_ram_addr;
      end
      default:   ;
    endcase
  end

  assign ram_en = fsm_ram_en || win_ram;
  assign ram_we = fsm_ram_we;
  assign ram_addr = fsm_ram_en ? fsm_ram_addr : sel_line;
  assign ram_wdata = {damaged_r, pend_r, line_r};

  // Loaded records, one line per channel and bank
  aq_ram_1rw #(
      .DEPTH(LINES),
      .WIDTH(LINE_W),
      .MACRO("fakeram_256x128")
  ) u_records (
      .clk    (clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // Start the fuse sequencer or the chains
  always_comb begin
    start_fuse  = 1'b0;
    start_chain = (state_r == RS_L_CHAINS);
    if ((state_r == RS_DECIDE) && !nc_found_r && !(fuse_cmd_r && (ur_found_r || load_fail_r)) &&
        (merge_due == '0)) begin
      start_fuse  = fuse_cmd_r;
      start_chain = !fuse_cmd_r;
    end
  end

  // Command sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      // Every reset begins with the fuse load
      state_r <= RS_FUSE;
      loading_r <= 1'b1;
      fuse_cmd_r <= 1'b0;
      merged_r <= 1'b0;
      cmd_enable_r <= '0;
      cmd_banks_m1_r <= '0;
      fresh_r <= '0;
      merge_set_r <= '0;
      busy_r <= 1'b0;
      done_r <= 1'b0;
      done_flag_r <= 1'b0;
      err_r <= REP_OK;
      ch_r <= '0;
      bank_r <= '0;
      spare_r <= '0;
      nc_found_r <= 1'b0;
      ur_found_r <= 1'b0;
      alloc_bank_r <= '0;
    end else begin
      done_r <= 1'b0;

      // Mark the allocations of the test's channels as not yet merged
      // A test with ECC on leaves the analyzers, the flags and MERGED as they
      // were. The mode is taken only here, to keep the configuration inputs
      // off the check and merge paths.
      if (i_test_start && !i_cfg.ecc_on) begin
        merged_r <= 1'b0;
        for (int c = 0; c < CHANNELS; c++) begin
          if (i_cfg.chan_enable[c]) begin
            fresh_r[c*BANKS+:BANKS] <= '1;
          end
        end
      end

      unique case (state_r)
        RS_IDLE: begin
          if (i_soft || i_fuse) begin
            // Hold the command's channels and banks, which the register lock keeps anyway,
            // to take the configuration inputs off the check and merge paths
            cmd_enable_r   <= i_cfg.chan_enable;
            cmd_banks_m1_r <= i_cfg.banks_m1;
            busy_r         <= 1'b1;
            done_flag_r    <= 1'b0;
            fuse_cmd_r     <= i_fuse;
            nc_found_r     <= 1'b0;
            ur_found_r     <= 1'b0;
            ch_r           <= '0;
            state_r        <= RS_CHECK;
          end
        end

        RS_CHECK: begin
          if ((bank_nc != '0) && !nc_found_r) begin
            nc_found_r <= 1'b1;
            nc_ch_r    <= ch_r;
            nc_bank_r  <= first_nc;
          end
          if ((bank_ur != '0) && !ur_found_r) begin
            ur_found_r <= 1'b1;
            ur_ch_r    <= ch_r;
            ur_bank_r  <= first_ur;
          end
          if (ch_r == CH_W'(CHANNELS - 1)) begin
            state_r <= RS_DECIDE;
          end else begin
            ch_r <= ch_r + 1'b1;
          end
        end

        RS_DECIDE: begin
          bank_r <= '0;
          ch_r   <= '0;
          if (nc_found_r || (fuse_cmd_r && (ur_found_r || load_fail_r))) begin
            state_r <= RS_FINISH;
          end else if (merge_due != '0) begin
            // Merge only allocations that no earlier command has merged
            merged_r    <= 1'b1;
            merge_set_r <= merge_due;
            state_r     <= RS_M_BANK;
          end else if (fuse_cmd_r) begin
            state_r <= RS_FUSE;
          end else begin
            state_r <= RS_CHAIN;
          end
        end

        // Merge the allocation, bank by bank
        RS_M_BANK: begin
          alloc_bank_r <= bank_r;
          ch_r <= '0;
          state_r <= RS_M_CHAN;
        end

        RS_M_CHAN: begin
          // Drop the allocation of a bank that is not repairable
          if (!merge_this) begin
            fresh_r[merge_line] <= fresh_r[merge_line] & ~merge_set_r[merge_line];
          end
          if (merge_this) begin
            state_r <= RS_M_READ;
          end else if (ch_r == CH_W'(CHANNELS - 1)) begin
            state_r <= RS_M_WRITE;
          end else begin
            ch_r <= ch_r + 1'b1;
          end
        end

        RS_M_READ: begin
          alloc_r <= i_alloc[ch_r];
          spare_r <= '0;
          state_r <= RS_M_ENTRY;
        end

        RS_M_ENTRY: begin
          if (entry_valid && !free_found) begin
            state_r <= RS_FINISH;
          end
          if (spare_r == SPARE_W'(SPARES - 1)) begin
            if (!entry_valid || free_found) begin
              state_r <= RS_M_WRITE;
            end
          end else begin
            spare_r <= spare_r + 1'b1;
          end
        end

        // Write the merged line back, or move on after a skipped channel
        RS_M_WRITE: begin
          if (merge_this) begin
            fresh_r[merge_line] <= 1'b0;
          end
          if (ch_r != CH_W'(CHANNELS - 1)) begin
            ch_r <= ch_r + 1'b1;
            state_r <= RS_M_CHAN;
          end else if (bank_r != cmd_banks_m1_r) begin
            bank_r  <= bank_r + 1'b1;
            state_r <= RS_M_BANK;
          end else begin
            state_r <= RS_DECIDE;
          end
        end

        // Go on to the chains after the load, or end a command
        RS_FUSE: begin
          if (fuse_done) begin
            state_r <= loading_r ? RS_L_CHAINS : RS_FINISH;
          end
        end

        // Load the chains with what the fuses held
        RS_L_CHAINS: state_r <= RS_CHAIN;

        RS_CHAIN: begin
          if (chain_done) begin
            state_r <= RS_FINISH;
          end
        end

        RS_FINISH: begin
          busy_r <= 1'b0;
          done_r <= !loading_r;
          loading_r <= 1'b0;
          done_flag_r <= 1'b1;
          err_r <= ((final_err_r == REP_OK) && ur_found_r) ? REP_UNREPAIRABLE : final_err_r;
          state_r <= RS_IDLE;
        end

        default: state_r <= RS_IDLE;
      endcase
    end
  end

  // Record the first error of the command
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      final_err_r <= REP_OK;
      err_ch_r    <= '0;
      err_bank_r  <= '0;
      err_spare_r <= '0;
      load_fail_r <= 1'b0;
    end else begin
      if (chain_miscompare && (final_err_r == REP_OK)) begin
        final_err_r <= REP_CHAIN_MISMATCH;
        err_ch_r    <= 8'(chain_err_ch);
        err_bank_r  <= 8'(chain_err_bank);
        err_spare_r <= chain_err_spare;
      end

      unique case (state_r)
        RS_IDLE: begin
          if (i_soft || i_fuse) begin
            final_err_r <= REP_OK;
            err_ch_r    <= '0;
            err_bank_r  <= '0;
            err_spare_r <= '0;
          end
        end

        RS_DECIDE: begin
          if (nc_found_r) begin
            final_err_r <= REP_NOT_COMPLETE;
            err_ch_r    <= 8'(nc_ch_r);
            err_bank_r  <= 8'(nc_bank_r);
          end else if (fuse_cmd_r && ur_found_r) begin
            final_err_r <= REP_UNREPAIRABLE;
            err_ch_r    <= 8'(ur_ch_r);
            err_bank_r  <= 8'(ur_bank_r);
          end else if (fuse_cmd_r && load_fail_r) begin
            final_err_r <= REP_FUSE_TIMEOUT;
          end
        end

        // Name the first unrepairable bank when no other error came first
        RS_FINISH: begin
          if ((final_err_r == REP_OK) && ur_found_r) begin
            err_ch_r   <= 8'(ur_ch_r);
            err_bank_r <= 8'(ur_bank_r);
          end
        end

        RS_M_ENTRY: begin
          if (entry_valid && !free_found) begin
            final_err_r <= REP_NO_SPARE;
            err_ch_r    <= 8'(ch_r);
            err_bank_r  <= 8'(bank_r);
            err_spare_r <= spare_r;
          end
        end

        default: ;
      endcase

      if (fuse_mismatch && (final_err_r == REP_OK)) begin
        final_err_r <= REP_FUSE_MISMATCH;
        err_ch_r    <= 8'(fuse_ch);
        err_bank_r  <= 8'(fuse_bank);
        err_spare_r <= fuse_spare;
      end

      if (fuse_timeout) begin
        final_err_r <= REP_FUSE_TIMEOUT;
        err_ch_r    <= 8'(fuse_ch);
        err_bank_r  <= 8'(fuse_bank);
        err_spare_r <= fuse_spare;
        if (loading_r) begin
          load_fail_r <= 1'b1;
        end
      end
    end
  end

  assign fuse_ch = fuse_line[LINE_AW-1-:CH_W];
  assign fuse_bank = fuse_line[BANK_W-1:0];
  assign line_fetch = (state_r == RS_M_READ) || fuse_fetch;
  assign fetch_line = fuse_fetch ? fuse_line : {ch_r, bank_r};

  // Fill and update the line buffer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_r    <= '0;
      damaged_r <= '0;
    end else begin
      if (line_fetch) begin
        line_r    <= line_valid_r[fetch_line] ? ram_line : '0;
        pend_r    <= line_valid_r[fetch_line] ? ram_pend : '0;
        damaged_r <= line_valid_r[fetch_line] ? ram_damaged : '0;
      end
      if ((state_r == RS_M_ENTRY) && entry_valid && free_found) begin
        line_r <= line_merged;
        pend_r <= pend_r | line_changed;
      end
      if (fuse_loaded) begin
        line_r[fuse_spare]    <= fuse_record;
        damaged_r[fuse_spare] <= fuse_damaged;
      end
      if (fuse_programmed) begin
        pend_r[fuse_spare] <= 1'b0;
      end
    end
  end

  assign line_store = ((state_r == RS_M_WRITE) && merge_this) || fuse_store;
  assign store_line = fuse_store ? fuse_line : {ch_r, bank_r};
  assign store_ch   = store_line[LINE_AW-1-:CH_W];
  assign store_bank = store_line[BANK_W-1:0];

  // Mark a stored line loaded and count its spares
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_valid_r <= '0;
      used_r <= '0;
    end else if (line_store) begin
      line_valid_r[store_line] <= 1'b1;
      used_r[store_ch][store_bank].rows <= line_rows;
      used_r[store_ch][store_bank].cols <= line_cols;
    end
  end

  // Count the words a fuse command programs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fuse_words_r <= '0;
    end else if ((state_r == RS_IDLE) && i_fuse) begin
      fuse_words_r <= '0;
    end else if (fuse_programmed) begin
      fuse_words_r <= fuse_words_r + 1'b1;
    end
  end

  assign status = {
    2'h0,
    load_fail_r,
    loading_r,
    err_spare_r,
    err_bank_r,
    err_ch_r,
    merged_r,
    fuse_cmd_r,
    done_flag_r,
    busy_r || loading_r,
    err_r
  };

  // Answer the repair window
  aq_repair_window #(
      .LINES  (LINES),
      .LINE_AW(LINE_AW)
  ) u_window (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_rbus       (i_rbus),
      .o_rbus       (o_rbus),
      .i_status     (status),
      .i_used       (used_r),
      .i_fuse_words (fuse_words_r),
      .i_line_valid (line_valid_r),
      .i_ram_busy   (fsm_ram_en),
      .o_ram_en     (win_ram),
      .o_line       (sel_line),
      .i_ram_line   (ram_line),
      .i_ram_damaged(ram_damaged)
  );

  assign o_busy = busy_r;
  assign o_done = done_r;
  assign o_err = err_r;
  assign o_loading = loading_r;
  assign o_alloc_bank = alloc_bank_r;
  assign o_used = used_r;

`ifndef SYNTHESIS
  a_done_ends_busy :
  assert property (@(posedge clk) disable iff (!rst_n) done_r |-> !busy_r);
  a_one_ram_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !(fsm_ram_en && win_ram));
  a_fuse_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (fuse_ram_en || fuse_fetch || fuse_loaded || fuse_programmed) |->
                   (state_r == RS_FUSE));
  a_pending_kept_with_ecc :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (i_test_start && i_cfg.ecc_on && (state_r != RS_M_CHAN) &&
                    (state_r != RS_M_WRITE)) |=> $stable(
      fresh_r
  ));
  a_merge_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ((state_r == RS_M_WRITE) && merge_this) |-> fresh_r[merge_line]);
  a_chain_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (chain_ram_en || chain_miscompare) |-> (state_r == RS_CHAIN));
`endif

endmodule
