// Redundancy analyzer

module aq_ra
  import aq_pkg::*;
#(
    parameter string MACRO = "fakeram_256x128",
    parameter string FIFO_MACRO = "fakeregfile_128x64",
    parameter int unsigned NODE_BUDGET = 4096
) (
    input  logic                            clk,
    input  logic                            rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the ECC mode affects the analysis
    input  cfg_t                            i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            i_start,
    input  bank_used_t    [      BANKS-1:0] i_seed,
    input  logic                            i_fail_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // only the word address of a fail is analyzed
    input  fail_rec_t                       i_fail,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          [ANA_LEVEL_W-1:0] o_level,
    input  logic                            i_finalize,
    input  logic                            i_complete,
    output logic                            o_final_done,
    output bank_verdict_t [      BANKS-1:0] o_verdict,
    input  logic          [     BANK_W-1:0] i_alloc_bank,
    output bank_alloc_t                     o_alloc,
    input  rbus_req_t                       i_rbus,
    output rbus_rsp_t                       o_rbus
);

  localparam int unsigned ENTRIES = SPARSE_ENTRIES;
  localparam int unsigned SLOT_W = $clog2(ENTRIES);
  localparam int unsigned COUNT_W = $clog2(ENTRIES + 1);
  localparam int unsigned NODE_W = $clog2(NODE_BUDGET + SPARES + 2);
  localparam int unsigned STAT_W = 32;

  // Window offsets
  localparam logic [7:0] RA_STATUS = 8'h00;
  localparam logic [7:0] RA_VERDICT_LO = 8'h04;
  localparam logic [7:0] RA_VERDICT_HI = 8'h08;
  localparam logic [7:0] RA_EARLY = 8'h0C;
  localparam logic [7:0] RA_ALLOC_BANK = 8'h10;
  localparam logic [7:0] RA_ALLOC_COUNT = 8'h14;
  localparam logic [7:0] RA_ALLOC_ROW0 = 8'h20;
  localparam logic [7:0] RA_ALLOC_COL0 = 8'h40;
  localparam logic [7:0] RA_ANALYZED_LO = 8'h50;
  localparam logic [7:0] RA_DROPPED_LO = 8'h54;
  localparam logic [7:0] RA_NODES = 8'h58;
  localparam logic [7:0] RA_ANALYZED_HI = 8'h5C;
  localparam logic [7:0] RA_DROPPED_HI = 8'h60;

  typedef enum logic [2:0] {
    FN_IDLE  = 3'd0,
    FN_TEST  = 3'd1,
    FN_DRAIN = 3'd2,
    FN_BANK  = 3'd3,
    FN_LOAD  = 3'd4,
    FN_ALLOC = 3'd5,
    FN_NEXT  = 3'd6,
    FN_DONE  = 3'd7
  } final_e;

  // Select the new spares of one bank
  // Entries past the counts are left from earlier tests and read as zero.
  function automatic bank_alloc_t list_of(
      input logic [BANK_W-1:0] bank, input logic [BANKS-1:0][SPARE_ROW_CNT_W-1:0] rows,
      input logic [BANKS-1:0][SPARE_COL_CNT_W-1:0] cols,
      input logic [BANKS-1:0][SPARE_ROWS-1:0][ROW_W-1:0] row_addr,
      input logic [BANKS-1:0][SPARE_COLS-1:0][COL_W-1:0] col_addr);
    bank_alloc_t list;
    list.rows = rows[bank];
    list.cols = cols[bank];
    for (int k = 0; k < SPARE_ROWS; k++) begin
      list.row_addr[k] = (SPARE_ROW_CNT_W'(k) < rows[bank]) ? row_addr[bank][k] : '0;
    end
    for (int k = 0; k < SPARE_COLS; k++) begin
      list.col_addr[k] = (SPARE_COL_CNT_W'(k) < cols[bank]) ? col_addr[bank][k] : '0;
    end
    return list;
  endfunction

  // Test mode
  logic bypass_start;
  logic ecc_test_r;
  logic [2:0] ecc_end_r;

  // Input FIFO
  word_addr_t fifo_in;
  word_addr_t fifo_out;
  logic fifo_ready;
  logic fifo_valid;
  logic fifo_pop;
  logic fifo_empty;
  logic fifo_push;

  // Latch the mode of the test at its start
  // A start with ECC on leaves the analysis of the last bypass test in place.
  assign bypass_start = i_start && !i_cfg.ecc_on;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ecc_test_r <= 1'b0;
    end else if (i_start) begin
      ecc_test_r <= i_cfg.ecc_on;
    end
  end

  assign fifo_push    = i_fail_valid && !ecc_test_r;
  assign fifo_empty   = (o_level == '0);
  assign fifo_in.bank = i_fail.bank;
  assign fifo_in.row  = i_fail.row;
  assign fifo_in.col  = i_fail.col;

  aq_cmp_fifo #(
      .WIDTH  ($bits(word_addr_t)),
      .DEPTH  (ANA_FIFO_DEPTH),
      .MACRO  (FIFO_MACRO),
      .LEVEL_W(ANA_LEVEL_W)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .i_flush(bypass_start),
      .i_valid(fifo_push),
      .o_ready(fifo_ready),
      .i_data(fifo_in),
      .o_valid(fifo_valid),
      .i_ready(fifo_pop),
      .o_data(fifo_out),
      .o_level(o_level)
  );

  // Front end
  logic analyzed;
  logic dropped;
  logic front_idle;
  logic [BANKS-1:0] unrepairable;
  logic [BANKS-1:0][COUNT_W-1:0] sparse;
  logic [BANKS-1:0][SPARE_ROW_CNT_W-1:0] must_rows;
  logic [BANKS-1:0][SPARE_COL_CNT_W-1:0] must_cols;
  logic [BANKS-1:0][SPARE_ROWS-1:0][ROW_W-1:0] must_row;
  logic [BANKS-1:0][SPARE_COLS-1:0][COL_W-1:0] must_col;
  bank_alloc_t shown;
  logic final_mode;
  logic load_valid;
  logic load_done;
  logic [ENTRIES-1:0] entry_valid;
  logic [SPARE_ROW_CNT_W-1:0] free_rows;
  logic [SPARE_COL_CNT_W-1:0] free_cols;
  logic probe_req;
  logic [SLOT_W-1:0] probe_slot;
  logic probe_valid;
  logic [ENTRIES-1:0] probe_row_eq;
  logic [ENTRIES-1:0] probe_col_eq;
  logic append_valid;
  logic append_col;
  logic [SLOT_W-1:0] append_slot;

  // Allocator
  logic alloc_start;
  logic alloc_done;
  logic alloc_found;
  logic [NODE_W-1:0] alloc_nodes;

  // Final control
  final_e state_r;
  logic bypass_done;
  logic [BANK_W-1:0] bank_r;
  logic complete_r;
  bank_verdict_t [BANKS-1:0] verdict_r;
  bank_alloc_t alloc_r;
  logic [STAT_W-1:0] analyzed_lo;
  logic [STAT_W-1:0] analyzed_hi;
  logic [STAT_W-1:0] dropped_lo;
  logic [STAT_W-1:0] dropped_hi;
  logic read_taken;
  logic [STAT_W-1:0] nodes_r;

  // Register window
  logic [BANK_W-1:0] select_r;
  rbus_rsp_t rsp_r;
  logic [REG_DW-1:0] read_data;
  logic read_ok;
  logic write_ok;
  logic [7:0] offset;

  aq_ra_front #(
      .MACRO(MACRO)
  ) u_front (
      .clk(clk),
      .rst_n(rst_n),
      .i_start(bypass_start),
      .i_seed(i_seed),
      .i_fail_valid(fifo_valid),
      .o_fail_ready(fifo_pop),
      .i_fail(fifo_out),
      .o_analyzed(analyzed),
      .o_dropped(dropped),
      .o_idle(front_idle),
      .o_unrepairable(unrepairable),
      .o_sparse(sparse),
      .o_must_rows(must_rows),
      .o_must_cols(must_cols),
      .o_must_row(must_row),
      .o_must_col(must_col),
      .i_final(final_mode),
      .i_load_valid(load_valid),
      .i_load_bank(bank_r),
      .o_load_done(load_done),
      .o_entry_valid(entry_valid),
      .o_free_rows(free_rows),
      .o_free_cols(free_cols),
      .i_probe_valid(probe_req),
      .i_probe_slot(probe_slot),
      .o_probe_valid(probe_valid),
      .o_probe_row_eq(probe_row_eq),
      .o_probe_col_eq(probe_col_eq),
      .i_append_valid(append_valid),
      .i_append_col(append_col),
      .i_append_slot(append_slot)
  );

  aq_ra_alloc #(
      .NODE_BUDGET(NODE_BUDGET)
  ) u_alloc (
      .clk(clk),
      .rst_n(rst_n),
      .i_start(alloc_start),
      .i_abort(bypass_start),
      .i_valid(entry_valid),
      .i_free_rows(free_rows),
      .i_free_cols(free_cols),
      .o_probe_valid(probe_req),
      .o_probe_slot(probe_slot),
      .i_probe_valid(probe_valid),
      .i_probe_row_eq(probe_row_eq),
      .i_probe_col_eq(probe_col_eq),
      .o_append_valid(append_valid),
      .o_append_col(append_col),
      .o_append_slot(append_slot),
      .o_done(alloc_done),
      .o_found(alloc_found),
      .o_nodes(alloc_nodes)
  );

  // Keep the front end in final mode after the allocation too, because the
  // cover lines added to the lists would otherwise trip its sparse bound check.
  assign final_mode  = !(state_r inside {FN_IDLE, FN_TEST, FN_DRAIN});
  assign load_valid  = (state_r == FN_BANK) && !unrepairable[bank_r] && (sparse[bank_r] != '0);
  assign alloc_start = (state_r == FN_LOAD) && load_done;

  // Step through the banks after the test
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r <= FN_IDLE;
      bank_r <= '0;
      complete_r <= 1'b0;
      for (int b = 0; b < BANKS; b++) begin
        verdict_r[b] <= '{complete: 1'b0, verdict: VERDICT_NOT_ANALYZED};
      end
    end else if (bypass_start) begin
      state_r <= FN_TEST;
      bank_r <= '0;
      complete_r <= 1'b0;
      for (int b = 0; b < BANKS; b++) begin
        verdict_r[b] <= '{complete: 1'b0, verdict: VERDICT_ANALYZING};
      end
    end else if (!ecc_test_r) begin
      case (state_r)
        FN_TEST, FN_DRAIN: begin
          for (int b = 0; b < BANKS; b++) begin
            if (unrepairable[b]) begin
              verdict_r[b] <= '{complete: 1'b0, verdict: VERDICT_UNREPAIRABLE};
            end
          end
          if ((state_r == FN_TEST) && i_finalize) begin
            state_r <= FN_DRAIN;
            complete_r <= i_complete;
          end
          if ((state_r == FN_DRAIN) && fifo_empty && front_idle) begin
            if (complete_r) begin
              state_r <= FN_BANK;
              bank_r  <= '0;
            end else begin
              state_r <= FN_DONE;
              for (int b = 0; b < BANKS; b++) begin
                verdict_r[b] <= '{
                    complete: 1'b0,
                    verdict: unrepairable[b] ? VERDICT_UNREPAIRABLE : VERDICT_NOT_ANALYZED
                };
              end
            end
          end
        end

        FN_BANK: begin
          if (unrepairable[bank_r]) begin
            verdict_r[bank_r] <= '{complete: 1'b1, verdict: VERDICT_UNREPAIRABLE};
            state_r <= FN_NEXT;
          end else if (sparse[bank_r] == '0) begin
            verdict_r[bank_r] <= '{complete: 1'b1, verdict: VERDICT_REPAIRABLE};
            state_r <= FN_NEXT;
          end else begin
            state_r <= FN_LOAD;
          end
        end

        FN_LOAD: begin
          if (load_done) begin
            state_r <= FN_ALLOC;
          end
        end

        FN_ALLOC: begin
          if (alloc_done) begin
            verdict_r[bank_r] <= '{
                complete: 1'b1,
                verdict: alloc_found ? VERDICT_REPAIRABLE : VERDICT_UNREPAIRABLE
            };
            state_r <= FN_NEXT;
          end
        end

        FN_NEXT: begin
          if (bank_r == BANK_W'(BANKS - 1)) begin
            state_r <= FN_DONE;
          end else begin
            bank_r  <= bank_r + 1'b1;
            state_r <= FN_BANK;
          end
        end

        default: begin
        end
      endcase
    end
  end

  // End a test with ECC on three cycles after its finalize
  // The analysis and its window are left alone, so this count stands in for
  // final done. The two extra cycles give the logger and the global
  // failing-bit count the margin to the end of busy that a bypass test has.
  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      ecc_end_r <= '0;
    end else if (ecc_test_r) begin
      ecc_end_r <= {ecc_end_r[1:0], ecc_end_r[0] || i_finalize};
    end
  end

  assign bypass_done  = (state_r == FN_DONE);
  assign o_final_done = ecc_test_r ? ecc_end_r[2] : bypass_done;
  assign o_verdict    = verdict_r;

  // Register the selected allocation
  always_ff @(posedge clk) begin
    alloc_r <= list_of(i_alloc_bank, must_rows, must_cols, must_row, must_col);
  end

  assign shown   = list_of(select_r, must_rows, must_cols, must_row, must_col);

  assign o_alloc = alloc_r;

  // Count analyzed and dropped fails
  aq_log_counter u_analyzed (
      .clk(clk),
      .rst_n(rst_n),
      .i_clear(bypass_start),
      .i_inc(analyzed),
      .i_snap(read_taken && (offset == RA_ANALYZED_LO)),
      .o_lo(analyzed_lo),
      .o_hi_snap(analyzed_hi)
  );

  aq_log_counter u_dropped (
      .clk(clk),
      .rst_n(rst_n),
      .i_clear(bypass_start),
      .i_inc(dropped),
      .i_snap(read_taken && (offset == RA_DROPPED_LO)),
      .o_lo(dropped_lo),
      .o_hi_snap(dropped_hi)
  );

  // Sum the allocator nodes
  // The sum stays below BANKS x NODE_BUDGET, so 32 bits never wrap.
  always_ff @(posedge clk) begin
    if (!rst_n || bypass_start) begin
      nodes_r <= '0;
    end else if (alloc_done && (state_r == FN_ALLOC)) begin
      nodes_r <= nodes_r + STAT_W'(alloc_nodes);
    end
  end

  // Decode the window
  assign offset = i_rbus.addr;

  always_comb begin
    read_data = '0;
    read_ok   = 1'b1;
    write_ok  = 1'b0;
    case (offset)
      RA_STATUS: begin
        read_data[0] = bypass_done;
        read_data[1] = (state_r != FN_IDLE) && (state_r != FN_DONE);
        read_data[2] = complete_r;
        read_data[3] = front_idle && fifo_empty;
        read_data[15:8] = o_level;
      end
      RA_VERDICT_LO: begin
        for (int b = 0; b < BANKS && b < 8; b++) begin
          read_data[4*b+:3] = verdict_r[b];
        end
      end
      RA_VERDICT_HI: begin
        for (int b = 8; b < BANKS; b++) begin
          read_data[4*(b-8)+:3] = verdict_r[b];
        end
      end
      RA_EARLY: read_data[BANKS-1:0] = unrepairable;
      RA_ALLOC_BANK: begin
        read_data[BANK_W-1:0] = select_r;
        write_ok = 1'b1;
      end
      RA_ALLOC_COUNT: begin
        read_data[SPARE_ROW_CNT_W-1:0] = shown.rows;
        read_data[8+:SPARE_COL_CNT_W]  = shown.cols;
      end
      RA_ANALYZED_LO: read_data = analyzed_lo;
      RA_ANALYZED_HI: read_data = analyzed_hi;
      RA_DROPPED_LO: read_data = dropped_lo;
      RA_DROPPED_HI: read_data = dropped_hi;
      RA_NODES: read_data = nodes_r;
      default: begin
        read_ok = 1'b0;
        for (int k = 0; k < SPARE_ROWS; k++) begin
          if (offset == RA_ALLOC_ROW0 + 8'(4 * k)) begin
            read_data[ROW_W-1:0] = shown.row_addr[k];
            read_ok = 1'b1;
          end
        end
        for (int k = 0; k < SPARE_COLS; k++) begin
          if (offset == RA_ALLOC_COL0 + 8'(4 * k)) begin
            read_data[COL_W-1:0] = shown.col_addr[k];
            read_ok = 1'b1;
          end
        end
      end
    endcase
  end

  assign read_taken = i_rbus.valid && !rsp_r.ready && !i_rbus.write;

  // Answer one cycle after the request, and take no new request in the answer
  // cycle, so a requester that holds valid until ready is served once.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_r <= '0;
      select_r <= '0;
    end else begin
      rsp_r <= '0;
      if (i_rbus.valid && !rsp_r.ready) begin
        rsp_r.ready <= 1'b1;
        if (i_rbus.write) begin
          rsp_r.err <= !write_ok;
          if (write_ok) begin
            select_r <= i_rbus.wdata[BANK_W-1:0];
          end
        end else begin
          rsp_r.err   <= !read_ok;
          rsp_r.rdata <= read_data;
        end
      end
    end
  end

  assign o_rbus = rsp_r;

`ifndef SYNTHESIS
  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) i_fail_valid |-> fifo_ready);
  a_no_fail_after_finalize :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (ecc_test_r ? ecc_end_r[0] : !(state_r inside {FN_IDLE, FN_TEST})) |->
                   !i_fail_valid);
  a_ecc_start_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (i_start && i_cfg.ecc_on) |-> (state_r inside {FN_IDLE, FN_DONE}));
  a_complete_only_when_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (verdict_r[bank_r].complete && !i_start) |-> complete_r);
  a_final_done_decided :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_final_done |-> (verdict_r[bank_r].verdict != VERDICT_ANALYZING));
  a_no_fail_taken_with_ecc :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ecc_test_r |-> (!(fifo_valid && fifo_pop) && !analyzed && !dropped));
  a_window_holds_with_ecc :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ((i_start && i_cfg.ecc_on) || (ecc_test_r && !i_start)) |=>
                   $stable(
      {
        state_r,
        bank_r,
        verdict_r,
        complete_r,
        unrepairable,
        must_rows,
        must_cols,
        must_row,
        must_col,
        sparse,
        nodes_r,
        analyzed_lo,
        dropped_lo,
        front_idle,
        o_level
      }
  ));
  a_done_with_ecc :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (ecc_test_r && !ecc_end_r[0] && i_finalize && !i_start) ##1 !i_start [* 2] |=>
                   o_final_done);
  a_not_done_early_with_ecc :
  assert property (@(posedge clk) disable iff (!rst_n) (ecc_test_r && $rose(
      o_final_done
  )) |-> $past(
      i_finalize, 3
  ));
`endif

endmodule
