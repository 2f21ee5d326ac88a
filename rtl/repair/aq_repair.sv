// Repair and fuse interface

module aq_repair
  import aq_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    // Only the channel enables, the bank count and the fuse timeout are used.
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
  localparam int unsigned BIT_CNT_W = 5;
  localparam int unsigned ISSUE_W = CH_W + 1;
  localparam logic [FUSE_TIMEOUT_W-1:0] FUSE_LOAD_TIMEOUT = 16'd1024;

  typedef enum logic [4:0] {
    RS_IDLE        = 5'd0,
    RS_CHECK       = 5'd1,
    RS_DECIDE      = 5'd2,
    RS_M_BANK      = 5'd3,
    RS_M_CHAN      = 5'd4,
    RS_M_READ      = 5'd5,
    RS_M_ENTRY     = 5'd6,
    RS_M_WRITE     = 5'd7,
    RS_C_LOAD      = 5'd8,
    RS_C_SHIFT     = 5'd9,
    RS_C_UPDATE    = 5'd10,
    RS_C_DRAIN     = 5'd11,
    RS_F_LINE      = 5'd12,
    RS_F_LINE_DATA = 5'd13,
    RS_F_RECORD    = 5'd14,
    RS_WAIT_LOW    = 5'd15,
    RS_WAIT_ACK    = 5'd16,
    RS_FINISH      = 5'd17,
    RS_F_WRITE     = 5'd18,
    RS_L_WRITE     = 5'd19,
    RS_L_QUIET     = 5'd20,
    RS_L_CHAINS    = 5'd21
  } rep_state_e;

  typedef enum logic [1:0] {
    WIN_IDLE = 2'd0,
    WIN_RAM  = 2'd1,
    WIN_DATA = 2'd2,
    WIN_RESP = 2'd3
  } win_state_e;

  // Command state
  rep_state_e state_r;
  logic fuse_cmd_r;
  logic merged_r;
  logic busy_r;
  logic done_r;
  logic done_flag_r;
  logic merge_this;
  rep_err_e err_r;
  rep_err_e final_err_r;
  logic [7:0] err_ch_r;
  logic [7:0] err_bank_r;
  logic [SPARE_W-1:0] err_spare_r;
  logic skipped_r;
  logic pass_r;
  logic [15:0] fuse_words_r;
  logic loading_r;
  logic load_fail_r;

  // Iteration
  logic [CH_W-1:0] ch_r;
  logic [BANK_W-1:0] bank_r;
  logic [SPARE_W-1:0] spare_r;
  logic [BIT_CNT_W-1:0] bit_r;
  logic [ISSUE_W-1:0] issue_r;
  logic capture_r;
  logic [CH_W-1:0] capture_ch_r;
  logic capture_line_valid_r;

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

  // Records
  logic [LINES-1:0] line_valid_r;
  rep_rec_t [SPARES-1:0] line_r;
  logic [SPARES-1:0] pend_r;
  logic [SPARES-1:0] damaged_r;
  logic [SPARES-1:0] word_done_r;
  logic [SPARES-1:0] line_changed;
  logic line_wrote_r;
  logic word_todo;
  rep_rec_t fuse_record;
  logic fuse_loadable;
  logic fuse_damaged;
  bank_alloc_t alloc_r;
  bank_used_t [CHANNELS-1:0][BANKS-1:0] used_r;
  logic [BANK_W-1:0] alloc_bank_r;

  // Merge of one entry
  logic entry_valid;
  logic free_found;
  rep_rec_t [SPARES-1:0] line_merged;
  logic [SPARE_ROW_CNT_W-1:0] line_rows;
  logic [SPARE_COL_CNT_W-1:0] line_cols;

  // Chain
  logic [CHANNELS-1:0][REP_REC_W-1:0] chain_buf_r;
  logic shift_r;
  logic update_r;
  logic [CHANNELS-1:0] sdo_r;
  logic [BANK_W-1:0] sdo_bank_r;
  logic [SPARE_W-1:0] sdo_spare_r;
  logic compare_r;
  logic [CHANNELS-1:0] miscompare_r;
  logic [BANK_W-1:0] compare_bank_r;
  logic [SPARE_W-1:0] compare_spare_r;
  logic [CH_W-1:0] first_miscompare;

  // Fuse handshake
  logic fuse_req_r;
  logic fuse_write_r;
  logic [FUSE_AW-1:0] fuse_addr_r;
  logic [FUSE_DW-1:0] fuse_wdata_r;
  logic [FUSE_TIMEOUT_W-1:0] wait_r;
  logic [FUSE_TIMEOUT_W-1:0] quiet_r;
  logic wait_expired;
  logic load_expired;
  logic hs_timeout;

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
  win_state_e win_state_r;
  logic [SPARE_W-1:0] sel_spare_r;
  logic [3:0] sel_bank_r;
  logic [3:0] sel_ch_r;
  logic sel_in_range;
  logic win_ram;
  logic rsp_ready_r;
  logic rsp_err_r;
  logic [REG_DW-1:0] rsp_rdata_r;
  logic [LINE_AW-1:0] sel_line;

  assign ram_line = ram_rdata[RECS_W-1:0];
  assign ram_pend = ram_rdata[RECS_W+:SPARES];
  assign ram_damaged = ram_rdata[LINE_W-1-:SPARES];
  // Take a word as a record only if nothing outside the record is blown. A word with any
  // other bit pattern would miscompare on every later read-back, so it holds its spare instead.
  assign fuse_loadable = i_fuse_rdata[REP_REC_W-1] && (i_fuse_rdata[FUSE_DW-1:REP_REC_W] == '0);
  assign fuse_record = fuse_loadable ? rep_rec_t'(i_fuse_rdata[REP_REC_W-1:0]) : '0;
  assign fuse_damaged = !fuse_loadable && (i_fuse_rdata != '0);
  assign sel_line = {sel_ch_r[CH_W-1:0], sel_bank_r[BANK_W-1:0]};
  assign sel_in_range = (32'(sel_spare_r) < SPARES) && (32'(sel_bank_r) < BANKS) &&
      (32'(sel_ch_r) < CHANNELS);
  assign merge_this = i_cfg.chan_enable[ch_r] && i_verdict[ch_r][bank_r].complete &&
      (i_verdict[ch_r][bank_r].verdict == VERDICT_REPAIRABLE);

  // Check the verdicts of one channel
  always_comb begin
    bank_nc  = '0;
    bank_ur  = '0;
    first_nc = '0;
    first_ur = '0;
    for (int b = 0; b < BANKS; b++) begin
      if (i_cfg.chan_enable[ch_r] && (BANK_W'(b) <= i_cfg.banks_m1)) begin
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

  // Pick the fuse words of the pass: new records when writing, every record when reading back
  assign word_todo = line_r[spare_r].valid && !word_done_r[spare_r] && (pass_r || pend_r[spare_r]);

  // Find the first miscomparing channel
  always_comb begin
    first_miscompare = '0;
    for (int c = CHANNELS - 1; c >= 0; c--) begin
      if (miscompare_r[c]) begin
        first_miscompare = CH_W'(c);
      end
    end
  end

  assign wait_expired = (i_cfg.fuse_timeout != '0) && ((wait_r + 1'b1) >= i_cfg.fuse_timeout);

  // The load runs before software can set FUSE_TIMEOUT, so it keeps the reset value
  assign load_expired = ((wait_r + 1'b1) >= FUSE_LOAD_TIMEOUT);

  // Time out a fuse wait, with the load's limit while loading
  always_comb begin
    unique case (state_r)
      RS_L_QUIET, RS_WAIT_LOW: hs_timeout = i_fuse_ack;
      RS_WAIT_ACK: hs_timeout = !i_fuse_ack;
      default: hs_timeout = 1'b0;
    endcase
    hs_timeout = hs_timeout && (loading_r ? load_expired : wait_expired);
  end

  // Use the RAM for the command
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
      RS_C_LOAD: begin
        fsm_ram_en   = (issue_r < ISSUE_W'(CHANNELS));
        fsm_ram_addr = {CH_W'(issue_r), bank_r};
      end
      RS_F_LINE: fsm_ram_en = 1'b1;
      RS_F_WRITE, RS_L_WRITE: begin
        fsm_ram_en = 1'b1;
        fsm_ram_we = 1'b1;
      end
      default:   ;
    endcase
  end

  assign win_ram = (win_state_r == WIN_RAM) && !fsm_ram_en;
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

  // Command sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r <= RS_L_QUIET;
      quiet_r <= '0;
      loading_r <= 1'b1;
      load_fail_r <= 1'b0;
      pend_r <= '0;
      damaged_r <= '0;
      word_done_r <= '0;
      line_wrote_r <= 1'b0;
      fuse_cmd_r <= 1'b0;
      merged_r <= 1'b0;
      busy_r <= 1'b0;
      done_r <= 1'b0;
      done_flag_r <= 1'b0;
      err_r <= REP_OK;
      final_err_r <= REP_OK;
      err_ch_r <= '0;
      err_bank_r <= '0;
      err_spare_r <= '0;
      skipped_r <= 1'b0;
      pass_r <= 1'b0;
      fuse_words_r <= '0;
      ch_r <= '0;
      bank_r <= '0;
      spare_r <= '0;
      bit_r <= '0;
      issue_r <= '0;
      capture_r <= 1'b0;
      nc_found_r <= 1'b0;
      ur_found_r <= 1'b0;
      line_valid_r <= '0;
      used_r <= '0;
      alloc_bank_r <= '0;
      shift_r <= 1'b0;
      update_r <= 1'b0;
      sdo_r <= '0;
      compare_r <= 1'b0;
      miscompare_r <= '0;
      fuse_req_r <= 1'b0;
      fuse_write_r <= 1'b0;
      fuse_addr_r <= '0;
      fuse_wdata_r <= '0;
      wait_r <= '0;
    end else begin
      done_r <= 1'b0;
      shift_r <= 1'b0;
      update_r <= 1'b0;
      capture_r <= 1'b0;
      compare_r <= shift_r && pass_r && (state_r != RS_IDLE);
      miscompare_r <= i_rep_sdi ^ sdo_r;
      compare_bank_r <= sdo_bank_r;
      compare_spare_r <= sdo_spare_r;

      if (i_test_start) begin
        merged_r <= 1'b0;
      end

      // Record the first chain miscompare
      if (compare_r && (miscompare_r != '0) && (final_err_r == REP_OK)) begin
        final_err_r <= REP_CHAIN_MISMATCH;
        err_ch_r    <= 8'(first_miscompare);
        err_bank_r  <= 8'(compare_bank_r);
        err_spare_r <= compare_spare_r;
      end

      unique case (state_r)
        RS_IDLE: begin
          if (i_soft || i_fuse) begin
            busy_r      <= 1'b1;
            done_flag_r <= 1'b0;
            fuse_cmd_r  <= i_fuse;
            final_err_r <= REP_OK;
            err_ch_r    <= '0;
            err_bank_r  <= '0;
            err_spare_r <= '0;
            skipped_r   <= 1'b0;
            nc_found_r  <= 1'b0;
            ur_found_r  <= 1'b0;
            ch_r        <= '0;
            state_r     <= RS_CHECK;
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
          if (nc_found_r) begin
            final_err_r <= REP_NOT_COMPLETE;
            err_ch_r    <= 8'(nc_ch_r);
            err_bank_r  <= 8'(nc_bank_r);
            state_r     <= RS_FINISH;
          end else if (fuse_cmd_r && ur_found_r) begin
            final_err_r <= REP_UNREPAIRABLE;
            err_ch_r    <= 8'(ur_ch_r);
            err_bank_r  <= 8'(ur_bank_r);
            state_r     <= RS_FINISH;
          end else if (fuse_cmd_r && load_fail_r) begin
            final_err_r <= REP_FUSE_TIMEOUT;
            state_r     <= RS_FINISH;
          end else if (!merged_r) begin
            merged_r <= 1'b1;
            state_r  <= RS_M_BANK;
          end else if (fuse_cmd_r) begin
            pass_r  <= 1'b0;
            state_r <= RS_F_LINE;
          end else begin
            pass_r  <= 1'b0;
            bank_r  <= BANK_W'(BANKS - 1);
            spare_r <= SPARE_W'(SPARES - 1);
            issue_r <= '0;
            state_r <= RS_C_LOAD;
          end
        end

        // Merge the allocation, bank by bank
        RS_M_BANK: begin
          alloc_bank_r <= bank_r;
          ch_r <= '0;
          state_r <= RS_M_CHAN;
        end

        RS_M_CHAN: begin
          if (merge_this) begin
            state_r <= RS_M_READ;
          end else begin
            if (i_cfg.chan_enable[ch_r] && !skipped_r) begin
              skipped_r  <= 1'b1;
              err_ch_r   <= 8'(ch_r);
              err_bank_r <= 8'(bank_r);
            end
            if (ch_r == CH_W'(CHANNELS - 1)) begin
              state_r <= RS_M_WRITE;
            end else begin
              ch_r <= ch_r + 1'b1;
            end
          end
        end

        RS_M_READ: begin
          line_r <= line_valid_r[{ch_r, bank_r}] ? ram_line : '0;
          pend_r <= line_valid_r[{ch_r, bank_r}] ? ram_pend : '0;
          damaged_r <= line_valid_r[{ch_r, bank_r}] ? ram_damaged : '0;
          alloc_r <= i_alloc[ch_r];
          spare_r <= '0;
          state_r <= RS_M_ENTRY;
        end

        RS_M_ENTRY: begin
          if (entry_valid) begin
            if (free_found) begin
              line_r <= line_merged;
              pend_r <= pend_r | line_changed;
            end else begin
              final_err_r <= REP_NO_SPARE;
              err_ch_r    <= 8'(ch_r);
              err_bank_r  <= 8'(bank_r);
              err_spare_r <= spare_r;
              state_r     <= RS_FINISH;
            end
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
            line_valid_r[{ch_r, bank_r}] <= 1'b1;
            used_r[ch_r][bank_r].rows <= line_rows;
            used_r[ch_r][bank_r].cols <= line_cols;
          end
          if (ch_r != CH_W'(CHANNELS - 1)) begin
            ch_r <= ch_r + 1'b1;
            state_r <= RS_M_CHAN;
          end else if (bank_r != i_cfg.banks_m1) begin
            bank_r  <= bank_r + 1'b1;
            state_r <= RS_M_BANK;
          end else begin
            state_r <= RS_DECIDE;
          end
        end

        // Load one record of every channel
        RS_C_LOAD: begin
          if (issue_r < ISSUE_W'(CHANNELS)) begin
            issue_r <= issue_r + 1'b1;
            capture_r <= 1'b1;
            capture_ch_r <= CH_W'(issue_r);
            capture_line_valid_r <= line_valid_r[{CH_W'(issue_r), bank_r}];
          end
          if (capture_r) begin
            chain_buf_r[capture_ch_r] <= capture_line_valid_r ? ram_line[spare_r] : '0;
          end
          if (capture_r && (capture_ch_r == CH_W'(CHANNELS - 1))) begin
            bit_r   <= '0;
            state_r <= RS_C_SHIFT;
          end
        end

        // Shift the record, most significant bit first
        RS_C_SHIFT: begin
          shift_r <= 1'b1;
          sdo_bank_r <= bank_r;
          sdo_spare_r <= spare_r;
          for (int c = 0; c < CHANNELS; c++) begin
            sdo_r[c] <= chain_buf_r[c][REP_REC_W-1];
            chain_buf_r[c] <= chain_buf_r[c] << 1;
          end
          if (bit_r != BIT_CNT_W'(REP_REC_W - 1)) begin
            bit_r <= bit_r + 1'b1;
          end else begin
            issue_r <= '0;
            if (spare_r != '0) begin
              spare_r <= spare_r - 1'b1;
              state_r <= RS_C_LOAD;
            end else if (bank_r != '0) begin
              spare_r <= SPARE_W'(SPARES - 1);
              bank_r  <= bank_r - 1'b1;
              state_r <= RS_C_LOAD;
            end else begin
              spare_r <= SPARE_W'(SPARES - 1);
              bank_r  <= BANK_W'(BANKS - 1);
              state_r <= pass_r ? RS_C_DRAIN : RS_C_UPDATE;
            end
          end
        end

        RS_C_UPDATE: begin
          update_r <= 1'b1;
          pass_r   <= 1'b1;
          state_r  <= RS_C_LOAD;
        end

        // Let the last compares retire
        RS_C_DRAIN: begin
          if (!shift_r && !compare_r) begin
            state_r <= RS_FINISH;
          end
        end

        // Program or read back the fuse words, line by line
        RS_F_LINE: begin
          state_r <= RS_F_LINE_DATA;
        end

        RS_F_LINE_DATA: begin
          line_r       <= line_valid_r[{ch_r, bank_r}] ? ram_line : '0;
          pend_r       <= line_valid_r[{ch_r, bank_r}] ? ram_pend : '0;
          damaged_r    <= line_valid_r[{ch_r, bank_r}] ? ram_damaged : '0;
          word_done_r  <= '0;
          line_wrote_r <= 1'b0;
          spare_r      <= '0;
          state_r      <= RS_F_RECORD;
        end

        RS_F_RECORD: begin
          if (word_todo) begin
            fuse_write_r <= !pass_r;
            fuse_addr_r  <= {ch_r, bank_r, spare_r};
            fuse_wdata_r <= FUSE_DW'(line_r[spare_r]);
            wait_r       <= '0;
            state_r      <= RS_WAIT_LOW;
          end else if (spare_r != SPARE_W'(SPARES - 1)) begin
            spare_r <= spare_r + 1'b1;
          end else if (line_wrote_r) begin
            state_r <= RS_F_WRITE;
          end else begin
            state_r <= RS_F_LINE;
            if (bank_r != BANK_W'(BANKS - 1)) begin
              bank_r <= bank_r + 1'b1;
            end else if (ch_r != CH_W'(CHANNELS - 1)) begin
              bank_r <= '0;
              ch_r   <= ch_r + 1'b1;
            end else if (!pass_r) begin
              pass_r <= 1'b1;
              bank_r <= '0;
              ch_r   <= '0;
            end else begin
              state_r <= RS_FINISH;
            end
          end
        end

        // Store the line with its new records marked as programmed
        RS_F_WRITE: begin
          line_wrote_r <= 1'b0;
          state_r <= RS_F_RECORD;
        end

        // Fuse handshake of a command or of the load
        RS_WAIT_LOW: begin
          if (!i_fuse_ack) begin
            fuse_req_r <= 1'b1;
            wait_r     <= '0;
            state_r    <= RS_WAIT_ACK;
          end else begin
            wait_r <= wait_r + 1'b1;
          end
        end

        RS_WAIT_ACK: begin
          if (i_fuse_ack) begin
            fuse_req_r <= 1'b0;
            wait_r <= '0;
            if (loading_r) begin
              line_r[spare_r] <= fuse_record;
              damaged_r[spare_r] <= fuse_damaged;
              if (spare_r != SPARE_W'(SPARES - 1)) begin
                spare_r     <= spare_r + 1'b1;
                fuse_addr_r <= {ch_r, bank_r, spare_r + 1'b1};
                state_r     <= RS_WAIT_LOW;
              end else begin
                state_r <= RS_L_WRITE;
              end
            end else begin
              if (fuse_write_r) begin
                fuse_words_r <= fuse_words_r + 1'b1;
                pend_r[spare_r] <= 1'b0;
                line_wrote_r <= 1'b1;
              end else if ((i_fuse_rdata != fuse_wdata_r) && (final_err_r == REP_OK)) begin
                final_err_r <= REP_FUSE_MISMATCH;
                err_ch_r    <= 8'(ch_r);
                err_bank_r  <= 8'(bank_r);
                err_spare_r <= spare_r;
              end
              word_done_r[spare_r] <= 1'b1;
              state_r <= RS_F_RECORD;
            end
          end else begin
            wait_r <= wait_r + 1'b1;
          end
        end

        // Wait until an access cut off by the reset can no longer be answered
        RS_L_QUIET: begin
          if (i_fuse_ack) begin
            quiet_r <= '0;
            wait_r  <= wait_r + 1'b1;
          end else begin
            wait_r  <= '0;
            quiet_r <= quiet_r + 1'b1;
            if ((quiet_r + 1'b1) >= FUSE_LOAD_TIMEOUT) begin
              state_r <= RS_WAIT_LOW;
            end
          end
        end

        // Keep the line read from the fuses, then go on or load the chains
        RS_L_WRITE: begin
          line_valid_r[{ch_r, bank_r}] <= 1'b1;
          used_r[ch_r][bank_r].rows <= line_rows;
          used_r[ch_r][bank_r].cols <= line_cols;
          spare_r <= '0;
          state_r <= RS_WAIT_LOW;
          if (bank_r != BANK_W'(BANKS - 1)) begin
            bank_r      <= bank_r + 1'b1;
            fuse_addr_r <= {ch_r, bank_r + 1'b1, SPARE_W'(0)};
          end else if (ch_r != CH_W'(CHANNELS - 1)) begin
            bank_r      <= '0;
            ch_r        <= ch_r + 1'b1;
            fuse_addr_r <= {ch_r + 1'b1, BANK_W'(0), SPARE_W'(0)};
          end else begin
            state_r <= RS_L_CHAINS;
          end
        end

        // Load the chains with what was read, the rest blank after a timeout
        RS_L_CHAINS: begin
          pass_r  <= 1'b0;
          bank_r  <= BANK_W'(BANKS - 1);
          spare_r <= SPARE_W'(SPARES - 1);
          issue_r <= '0;
          state_r <= RS_C_LOAD;
        end

        RS_FINISH: begin
          busy_r <= 1'b0;
          done_r <= !loading_r;
          loading_r <= 1'b0;
          done_flag_r <= 1'b1;
          err_r <= ((final_err_r == REP_OK) && skipped_r) ? REP_UNREPAIRABLE : final_err_r;
          state_r <= RS_IDLE;
        end

        default: state_r <= RS_IDLE;
      endcase

      // Give up a timed-out fuse wait, keeping what the load has read so far
      if (hs_timeout) begin
        fuse_req_r  <= 1'b0;
        final_err_r <= REP_FUSE_TIMEOUT;
        err_ch_r    <= 8'(ch_r);
        err_bank_r  <= 8'(bank_r);
        err_spare_r <= spare_r;
        if (loading_r) begin
          load_fail_r <= 1'b1;
          state_r     <= RS_L_CHAINS;
        end else begin
          state_r <= RS_FINISH;
        end
      end

      // Clear the word count when a fuse command starts
      if ((state_r == RS_IDLE) && i_fuse) begin
        fuse_words_r <= '0;
      end
    end
  end

  // Repair window
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_state_r <= WIN_IDLE;
      sel_spare_r <= '0;
      sel_bank_r <= '0;
      sel_ch_r <= '0;
      rsp_ready_r <= 1'b0;
      rsp_err_r <= 1'b0;
      rsp_rdata_r <= '0;
    end else begin
      rsp_ready_r <= 1'b0;
      unique case (win_state_r)
        WIN_IDLE: begin
          if (i_rbus.valid) begin
            rsp_err_r   <= 1'b0;
            rsp_rdata_r <= '0;
            win_state_r <= WIN_RESP;
            rsp_ready_r <= 1'b1;
            unique case (i_rbus.addr)
              8'h00: begin
                if (i_rbus.write) begin
                  rsp_err_r <= 1'b1;
                end else begin
                  rsp_rdata_r <= {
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
                end
              end
              8'h04: begin
                if (i_rbus.write) begin
                  sel_spare_r <= i_rbus.wdata[3:0];
                  sel_bank_r  <= i_rbus.wdata[11:8];
                  sel_ch_r    <= i_rbus.wdata[19:16];
                end else begin
                  rsp_rdata_r[3:0]   <= sel_spare_r;
                  rsp_rdata_r[11:8]  <= sel_bank_r;
                  rsp_rdata_r[19:16] <= sel_ch_r;
                end
              end
              8'h08: begin
                if (i_rbus.write) begin
                  rsp_err_r <= 1'b1;
                end else begin
                  rsp_ready_r <= 1'b0;
                  win_state_r <= WIN_RAM;
                end
              end
              8'h0C: begin
                if (i_rbus.write) begin
                  rsp_err_r <= 1'b1;
                end else if (sel_in_range) begin
                  rsp_rdata_r[3:0] <= used_r[sel_line[LINE_AW-1-:CH_W]][sel_line[BANK_W-1:0]].rows;
                  rsp_rdata_r[10:8] <= used_r[sel_line[LINE_AW-1-:CH_W]][sel_line[BANK_W-1:0]].cols;
                end
              end
              8'h10: begin
                if (i_rbus.write) begin
                  rsp_err_r <= 1'b1;
                end else begin
                  rsp_rdata_r[15:0] <= fuse_words_r;
                end
              end
              default: rsp_err_r <= 1'b1;
            endcase
          end
        end

        WIN_RAM: begin
          if (win_ram) begin
            win_state_r <= WIN_DATA;
          end
        end

        WIN_DATA: begin
          if (sel_in_range && line_valid_r[sel_line]) begin
            rsp_rdata_r <= REG_DW'({ram_damaged[sel_spare_r], ram_line[sel_spare_r]});
          end
          rsp_ready_r <= 1'b1;
          win_state_r <= WIN_RESP;
        end

        WIN_RESP: win_state_r <= WIN_IDLE;

        default: win_state_r <= WIN_IDLE;
      endcase
    end
  end

  assign o_busy = busy_r;
  assign o_done = done_r;
  assign o_err = err_r;
  assign o_loading = loading_r;
  assign o_alloc_bank = alloc_bank_r;
  assign o_used = used_r;
  // Drop the chain and fuse strobes in the first reset cycle, as the array lanes do
  assign o_rep_shift = shift_r && rst_n;
  assign o_rep_update = update_r && rst_n;
  assign o_rep_sdo = sdo_r;
  assign o_fuse_req = fuse_req_r && rst_n;
  assign o_fuse_write = fuse_write_r;
  assign o_fuse_addr = fuse_addr_r;
  assign o_fuse_wdata = fuse_wdata_r;
  assign o_rbus.ready = rsp_ready_r;
  assign o_rbus.err = rsp_err_r;
  assign o_rbus.rdata = rsp_rdata_r;

`ifndef SYNTHESIS
  a_shift_not_update :
  assert property (@(posedge clk) disable iff (!rst_n) !(shift_r && update_r));
  a_fuse_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (fuse_req_r && $past(
      fuse_req_r
  )) |-> $stable(
      {fuse_write_r, fuse_addr_r, fuse_wdata_r}
  ));
  a_fuse_req_after_ack_low :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(fuse_req_r) |-> $past(!i_fuse_ack));
  a_done_ends_busy :
  assert property (@(posedge clk) disable iff (!rst_n) done_r |-> !busy_r);
  a_one_ram_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !(fsm_ram_en && win_ram));
  a_loaded_word_blank_above :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fuse_record.valid |-> (i_fuse_rdata == FUSE_DW'(fuse_record)));
  a_loaded_or_damaged :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (i_fuse_rdata != '0) |-> (fuse_record.valid != fuse_damaged));
`endif

endmodule
