// Fail logger

module aq_log
  import aq_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the row bin shift is used
    input  cfg_t                      i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      i_start,
    input  logic                      i_fail_valid,
    input  fail_rec_t                 i_fail,
    input  chan_evt_t                 i_evt,
    input  ch_state_e                 i_state,
    input  ch_err_e                   i_err,
    input  logic      [  BOUND_W-1:0] i_steps,
    input  logic                      i_isolated,
    input  logic      [DISCARD_W-1:0] i_discard,
    input  rbus_req_t                 i_rbus,
    output rbus_rsp_t                 o_rbus
);

  localparam int unsigned COUNTERS = 9;
  localparam int unsigned FIFO_LEVEL_W = $clog2(FAIL_FIFO_DEPTH + 1);
  localparam int unsigned COL_INDEX_W = BANK_W + COL_W;
  localparam int unsigned COL_ENTRIES = BANKS << COL_W;
  localparam int unsigned BIN_W = BOUND_W;
  localparam int unsigned HIST_INDEX_W = 10;
  localparam int unsigned HIST_SELECT_BIT = 16;
  localparam logic [7:0] CH_HIST_DATA_HI = 8'h80;
  localparam logic [7:0] COUNTER_FIRST = CH_FAIL_WORDS_LO;
  localparam logic [7:0] COUNTER_LAST = CH_REREADS_HI;

  typedef enum int unsigned {
    CNT_FAIL_WORDS = 0,
    CNT_FAIL_BITS  = 1,
    CNT_PARITY     = 2,
    CNT_LATE       = 3,
    CNT_SPURIOUS   = 4,
    CNT_BROKEN     = 5,
    CNT_DROPPED    = 6,
    CNT_INTERMIT   = 7,
    CNT_REREADS    = 8
  } counter_e;

  // Input registers
  logic rec_valid_r;
  fail_rec_t rec_r;
  chan_evt_t evt_r;
  logic [DISCARD_W-1:0] discard_r;

  // Counters
  logic [COUNTERS-1:0][POP_W-1:0] counter_inc;
  logic [COUNTERS-1:0] counter_snap;
  logic [COUNTERS-1:0][31:0] counter_lo;
  logic [COUNTERS-1:0][31:0] counter_hi;
  logic [31:0] steps_hi_r;
  logic [32:0] discarded_sum;
  logic [31:0] discarded_r;

  // Fail FIFO
  logic fifo_ready;
  logic fifo_valid;
  fail_rec_t fifo_head;
  logic [FIFO_LEVEL_W-1:0] fifo_level;
  logic fifo_pop;
  logic dropped;
  logic overflow_r;

  // Histograms
  logic [COL_INDEX_W-1:0] col_index;
  logic [ROW_BIN_W-1:0] row_index;
  logic col_rd_start;
  logic row_rd_start;
  logic col_rd_valid;
  logic row_rd_valid;
  logic [BIN_W-1:0] col_rd_data;
  logic [BIN_W-1:0] row_rd_data;
  logic hist_done;
  logic [BIN_W-1:0] hist_data;
  logic [HIST_INDEX_W-1:0] hist_index_r;
  logic hist_row_r;
  logic [31:0] hist_hi_r;

  // Register access
  logic take;
  logic [7:0] offset;
  logic is_read;
  logic is_write;
  logic counter_hit;
  logic [3:0] counter_sel;
  logic hist_read;
  logic busy_r;
  logic ready_r;
  logic err_r;
  logic [REG_DW-1:0] rdata_r;
  logic [REG_DW-1:0] read_data;
  logic read_err;
  logic [REG_DW-1:0] head0;
  logic [REG_DW-1:0] head1;
  logic [REG_DW-1:0] head2;
  logic [REG_DW-1:0] head3;
  logic [2*REG_DW-1:0] head_mask;

  // Register the comparator outputs
  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      rec_valid_r <= 1'b0;
      evt_r <= '0;
      discard_r <= '0;
    end else begin
      rec_valid_r <= i_fail_valid;
      evt_r <= i_evt;
      discard_r <= i_discard;
    end
  end

  always_ff @(posedge clk) begin
    if (i_fail_valid) begin
      rec_r <= i_fail;
    end
  end

  // Count
  assign dropped = rec_valid_r && !fifo_ready;

  always_comb begin
    counter_inc = '0;
    counter_inc[CNT_FAIL_WORDS] = POP_W'(rec_valid_r);
    counter_inc[CNT_FAIL_BITS] = rec_valid_r ? rec_r.popcount : '0;
    counter_inc[CNT_PARITY] = POP_W'(evt_r.parity_err);
    counter_inc[CNT_LATE] = POP_W'(evt_r.late);
    counter_inc[CNT_SPURIOUS] = POP_W'(evt_r.spurious);
    counter_inc[CNT_BROKEN] = POP_W'(evt_r.broken_pair);
    counter_inc[CNT_DROPPED] = POP_W'(dropped);
    counter_inc[CNT_INTERMIT] = POP_W'(evt_r.intermittent);
    counter_inc[CNT_REREADS] = POP_W'(evt_r.reread);
  end

  for (genvar k = 0; k < COUNTERS; k++) begin : g_counter
    if (k == CNT_FAIL_BITS) begin : g_wide
      aq_log_counter #(
          .INC_W(POP_W)
      ) u_counter (
          .clk(clk),
          .rst_n(rst_n),
          .i_clear(i_start),
          .i_inc(counter_inc[k]),
          .i_snap(counter_snap[k]),
          .o_lo(counter_lo[k]),
          .o_hi_snap(counter_hi[k])
      );
    end else begin : g_single
      aq_log_counter #(
          .INC_W(1)
      ) u_counter (
          .clk(clk),
          .rst_n(rst_n),
          .i_clear(i_start),
          .i_inc(counter_inc[k][0]),
          .i_snap(counter_snap[k]),
          .o_lo(counter_lo[k]),
          .o_hi_snap(counter_hi[k])
      );
      /* verilator lint_off UNUSEDSIGNAL */  // single-event counters use bit 0
      logic [POP_W-1:0] unused_inc;
      /* verilator lint_on UNUSEDSIGNAL */
      assign unused_inc = counter_inc[k];
    end
  end

  // Count discarded reads, holding at the top
  assign discarded_sum = {1'b0, discarded_r} + 33'(discard_r);

  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      discarded_r <= '0;
    end else begin
      discarded_r <= discarded_sum[32] ? '1 : discarded_sum[31:0];
    end
  end

  // Keep the records
  aq_cmp_fifo #(
      .WIDTH  ($bits(fail_rec_t)),
      .DEPTH  (FAIL_FIFO_DEPTH),
      .MACRO  ("fakeregfile_64x64"),
      .LEVEL_W(FIFO_LEVEL_W)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .i_flush(i_start),
      .i_valid(rec_valid_r),
      .o_ready(fifo_ready),
      .i_data(rec_r),
      .o_valid(fifo_valid),
      .i_ready(fifo_pop),
      .o_data(fifo_head),
      .o_level(fifo_level)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      overflow_r <= 1'b0;
    end else if (dropped) begin
      overflow_r <= 1'b1;
    end
  end

  // Bin the records
  assign col_index = {rec_r.bank, rec_r.col};
  assign row_index = ROW_BIN_W'(rec_r.row >> i_cfg.row_bin_shift);

  aq_log_hist #(
      .ENTRIES(COL_ENTRIES),
      .INDEX_W(COL_INDEX_W),
      .BIN_W  (BIN_W)
  ) u_col_hist (
      .clk(clk),
      .rst_n(rst_n),
      .i_clear(i_start),
      .i_upd_valid(rec_valid_r),
      .i_upd_index(col_index),
      .i_rd_start(col_rd_start),
      .i_rd_index(hist_index_r[COL_INDEX_W-1:0]),
      .o_rd_valid(col_rd_valid),
      .o_rd_data(col_rd_data)
  );

  aq_log_hist #(
      .ENTRIES(ROW_BINS),
      .INDEX_W(ROW_BIN_W),
      .BIN_W  (BIN_W)
  ) u_row_hist (
      .clk(clk),
      .rst_n(rst_n),
      .i_clear(i_start),
      .i_upd_valid(rec_valid_r),
      .i_upd_index(row_index),
      .i_rd_start(row_rd_start),
      .i_rd_index(hist_index_r[ROW_BIN_W-1:0]),
      .o_rd_valid(row_rd_valid),
      .o_rd_data(row_rd_data)
  );

  assign hist_done = col_rd_valid || row_rd_valid;
  assign hist_data = row_rd_valid ? row_rd_data : col_rd_data;

  // Decode the request
  assign take = i_rbus.valid && !busy_r && !ready_r;
  assign offset = i_rbus.addr;
  assign is_read = take && !i_rbus.write;
  assign is_write = take && i_rbus.write;
  assign counter_hit = (offset >= COUNTER_FIRST) && (offset <= COUNTER_LAST)
                     && (offset[1:0] == 2'b00);
  assign counter_sel = 4'((offset - COUNTER_FIRST) >> 3);
  assign hist_read = is_read && (offset == CH_HIST_DATA);
  assign col_rd_start = hist_read && !hist_row_r;
  assign row_rd_start = hist_read && hist_row_r;
  assign fifo_pop = is_write && (offset == CH_FIFO_POP) && fifo_valid;

  always_comb begin
    for (int k = 0; k < COUNTERS; k++) begin
      counter_snap[k] = is_read && counter_hit && !offset[2] && (counter_sel == 4'(k));
    end
  end

  // Lay out the head record
  assign head_mask = (2 * REG_DW)'(fifo_head.mask);
  always_comb begin
    head0 = '0;
    head1 = '0;
    head2 = '0;
    head3 = '0;
    if (fifo_valid) begin
      head0[ROW_W-1:0] = fifo_head.row;
      head0[17+:COL_W] = fifo_head.col;
      head0[23+:BANK_W] = fifo_head.bank;
      head0[31] = 1'b1;
      head1 = head_mask[REG_DW-1:0];
      head2[POP_W-1:0] = fifo_head.popcount;
      head2[8+:PAT_IDX_W] = fifo_head.pattern;
      head2[16+:PC_W] = fifo_head.pc;
      head2[26:25] = fifo_head.fclass;
      head2[27] = fifo_head.parity_err;
      head3 = head_mask[2*REG_DW-1:REG_DW];
    end
  end

  // Read multiplexer
  always_comb begin
    read_data = '0;
    read_err  = 1'b0;
    if (counter_hit) begin
      read_data = offset[2] ? counter_hi[counter_sel] : counter_lo[counter_sel];
    end else begin
      unique case (offset)
        CH_STATUS: begin
          read_data[2:0] = i_state;
          read_data[6:4] = i_err;
          read_data[8]   = i_isolated;
          read_data[16]  = fifo_valid;
          read_data[17]  = !fifo_ready;
          read_data[18]  = overflow_r;
        end
        CH_STEPS_LO: read_data = i_steps[31:0];
        CH_STEPS_HI: read_data = steps_hi_r;
        CH_FIFO_STATUS: begin
          read_data[FIFO_LEVEL_W-1:0] = fifo_level;
          read_data[8] = !fifo_ready;
          read_data[9] = overflow_r;
        end
        CH_FIFO_POP: read_data = '0;
        CH_HEAD0: read_data = head0;
        CH_HEAD1: read_data = head1;
        CH_HEAD2: read_data = head2;
        CH_HEAD3: read_data = head3;
        CH_HIST_ADDR: begin
          read_data[HIST_INDEX_W-1:0] = hist_index_r;
          read_data[HIST_SELECT_BIT]  = hist_row_r;
        end
        CH_HIST_DATA_HI: read_data = hist_hi_r;
        CH_DISCARDED: read_data = discarded_r;
        default: read_err = 1'b1;
      endcase
    end
  end

  // Answer the bus
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_r  <= 1'b0;
      ready_r <= 1'b0;
      err_r   <= 1'b0;
      rdata_r <= '0;
    end else begin
      ready_r <= 1'b0;
      if (hist_read) begin
        busy_r <= 1'b1;
      end else if (busy_r && hist_done) begin
        busy_r  <= 1'b0;
        ready_r <= 1'b1;
        err_r   <= 1'b0;
        rdata_r <= hist_data[31:0];
      end else if (is_read) begin
        ready_r <= 1'b1;
        err_r   <= read_err;
        rdata_r <= read_data;
      end else if (is_write) begin
        ready_r <= 1'b1;
        err_r   <= (offset != CH_FIFO_POP) && (offset != CH_HIST_ADDR);
        rdata_r <= '0;
      end
    end
  end

  // Window state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hist_index_r <= '0;
      hist_row_r   <= 1'b0;
    end else if (is_write && (offset == CH_HIST_ADDR)) begin
      hist_index_r <= i_rbus.wdata[HIST_INDEX_W-1:0];
      hist_row_r   <= i_rbus.wdata[HIST_SELECT_BIT];
    end else if (busy_r && hist_done) begin
      hist_index_r <= hist_index_r + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      steps_hi_r <= '0;
      hist_hi_r  <= '0;
    end else begin
      if (is_read && (offset == CH_STEPS_LO)) begin
        steps_hi_r <= 32'(i_steps[BOUND_W-1:32]);
      end
      if (busy_r && hist_done) begin
        hist_hi_r <= 32'(hist_data[BIN_W-1:32]);
      end
    end
  end

  assign o_rbus.ready = ready_r;
  assign o_rbus.err   = err_r;
  assign o_rbus.rdata = rdata_r;

`ifndef SYNTHESIS
  a_drop_only_full :
  assert property (@(posedge clk) disable iff (!rst_n) dropped |-> (fifo_level == FIFO_LEVEL_W'(FAIL_FIFO_DEPTH)));
  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_level <= FIFO_LEVEL_W'(FAIL_FIFO_DEPTH));
  a_fifo_valid_level :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_valid == (fifo_level != '0));
  a_discarded_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) !i_start |=> (discarded_r >= $past(
      discarded_r
  )));
  a_hist_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) hist_done |-> busy_r);
`endif

endmodule
