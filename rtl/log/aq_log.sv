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
    input  logic                      i_syn_valid,
    input  syn_evt_t                  i_syn,
    input  rbus_req_t                 i_rbus,
    output rbus_rsp_t                 o_rbus
);

  localparam int unsigned COUNTERS = 12;
  localparam int unsigned COUNTER_SEL_W = $clog2(COUNTERS);
  localparam int unsigned FIFO_LEVEL_W = $clog2(FAIL_FIFO_DEPTH + 1);
  localparam int unsigned MACRO_WORD_W = 64;
  localparam int unsigned COL_INDEX_W = BANK_W + COL_W;
  localparam int unsigned COL_ENTRIES = BANKS << COL_W;
  localparam int unsigned BIN_W = BOUND_W;
  localparam int unsigned HIST_INDEX_W = 10;
  localparam int unsigned HIST_SELECT_BIT = 16;
  localparam logic [7:0] CH_HIST_DATA_HI = 8'h80;
  localparam logic [7:0] FAIL_COUNTER_FIRST = CH_FAIL_WORDS_LO;
  localparam logic [7:0] FAIL_COUNTER_LAST = CH_REREADS_HI;
  localparam logic [7:0] SYN_COUNTER_FIRST = CH_CORRECTED_LO;
  localparam logic [7:0] SYN_COUNTER_LAST = CH_SYN_DROPPED_HI;

  typedef enum int unsigned {
    CNT_FAIL_WORDS = 0,
    CNT_FAIL_BITS  = 1,
    CNT_PARITY     = 2,
    CNT_LATE       = 3,
    CNT_SPURIOUS   = 4,
    CNT_BROKEN     = 5,
    CNT_DROPPED    = 6,
    CNT_INTERMIT   = 7,
    CNT_REREADS    = 8,
    CNT_CORRECTED  = 9,
    CNT_UNCORR     = 10,
    CNT_SYN_DROP   = 11
  } counter_e;

  // Input registers
  logic rec_valid_r;
  fail_rec_t rec_r;
  chan_evt_t evt_r;
  logic [DISCARD_W-1:0] discard_r;
  logic syn_valid_r;
  syn_evt_t syn_r;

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
  logic fifo_overflow;

  // Syndrome FIFO
  logic syn_ready;
  logic syn_valid;
  syn_evt_t syn_head;
  logic [FIFO_LEVEL_W-1:0] syn_level;
  logic syn_pop;
  logic syn_dropped;
  logic syn_overflow;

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
  logic fail_counter_hit;
  logic syn_counter_hit;
  logic counter_hit;
  logic [COUNTER_SEL_W-1:0] counter_sel;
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
  logic [REG_DW-1:0] head4;
  logic [2*REG_DW-1:0] head_mask;
  logic [REG_DW-1:0] syn_head0;
  logic [REG_DW-1:0] syn_head1;

  // Register the comparator outputs
  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      rec_valid_r <= 1'b0;
      discard_r   <= '0;
      syn_valid_r <= 1'b0;
    end else begin
      rec_valid_r <= i_fail_valid;
      discard_r   <= i_discard;
      syn_valid_r <= i_syn_valid;
    end
  end

  // Drop all events at a start but a spurious one, which the new test counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt_r <= '0;
    end else if (i_start) begin
      evt_r <= '{spurious: i_evt.spurious, default: 1'b0};
    end else begin
      evt_r <= i_evt;
    end
  end

  always_ff @(posedge clk) begin
    if (i_fail_valid) begin
      rec_r <= i_fail;
    end
    if (i_syn_valid) begin
      syn_r <= i_syn;
    end
  end

  // Count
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
    counter_inc[CNT_CORRECTED] = POP_W'(syn_valid_r && (syn_r.severity == SEV_CORRECTED));
    counter_inc[CNT_UNCORR] = POP_W'(syn_valid_r && syn_r.severity[1]);
    counter_inc[CNT_SYN_DROP] = POP_W'(syn_dropped);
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
          .INC_W(1),
          .COUNT_AT_CLEAR(k == CNT_SPURIOUS)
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

  // Keep each FIFO entry within its macro words
  if ($bits(fail_rec_t) > 2 * MACRO_WORD_W) begin : g_fail_fit
    $error("fail record exceeds two macro words");
  end
  if ($bits(syn_evt_t) > MACRO_WORD_W) begin : g_syn_fit
    $error("syndrome event exceeds one macro word");
  end

  // Keep the records
  aq_log_fifo #(
      .WIDTH  ($bits(fail_rec_t)),
      .DEPTH  (FAIL_FIFO_DEPTH),
      .MACRO  ("fakeregfile_64x64"),
      .LEVEL_W(FIFO_LEVEL_W)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .i_clear(i_start),
      .i_push(rec_valid_r),
      .i_data(rec_r),
      .i_pop(fifo_pop),
      .o_valid(fifo_valid),
      .o_head(fifo_head),
      .o_level(fifo_level),
      .o_ready(fifo_ready),
      .o_dropped(dropped),
      .o_overflow(fifo_overflow)
  );

  // Keep the syndrome events
  aq_log_fifo #(
      .WIDTH  ($bits(syn_evt_t)),
      .DEPTH  (SYN_FIFO_DEPTH),
      .MACRO  ("fakeregfile_64x64"),
      .LEVEL_W(FIFO_LEVEL_W)
  ) u_syn_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .i_clear(i_start),
      .i_push(syn_valid_r),
      .i_data(syn_r),
      .i_pop(syn_pop),
      .o_valid(syn_valid),
      .o_head(syn_head),
      .o_level(syn_level),
      .o_ready(syn_ready),
      .o_dropped(syn_dropped),
      .o_overflow(syn_overflow)
  );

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
  assign fail_counter_hit = (offset >= FAIL_COUNTER_FIRST) && (offset <= FAIL_COUNTER_LAST);
  assign syn_counter_hit = (offset >= SYN_COUNTER_FIRST) && (offset <= SYN_COUNTER_LAST);
  assign counter_hit = (fail_counter_hit || syn_counter_hit) && (offset[1:0] == 2'b00);
  assign counter_sel = syn_counter_hit
                     ? COUNTER_SEL_W'((offset - SYN_COUNTER_FIRST + 8'(8 * CNT_CORRECTED)) >> 3)
                     : COUNTER_SEL_W'((offset - FAIL_COUNTER_FIRST) >> 3);
  assign hist_read = is_read && (offset == CH_HIST_DATA);
  assign col_rd_start = hist_read && !hist_row_r;
  assign row_rd_start = hist_read && hist_row_r;
  assign fifo_pop = is_write && (offset == CH_FIFO_POP);
  assign syn_pop = is_write && (offset == CH_SYN_POP);

  always_comb begin
    for (int k = 0; k < COUNTERS; k++) begin
      counter_snap[k] = is_read && counter_hit && !offset[2] && (counter_sel == COUNTER_SEL_W'(k));
    end
  end

  // Place a head address, shared by both FIFOs
  function automatic logic [REG_DW-1:0] head_address(
      input logic valid, input logic [BANK_W-1:0] bank, input logic [ROW_W-1:0] row,
      input logic [COL_W-1:0] col);
    logic [REG_DW-1:0] word;
    word = '0;
    if (valid) begin
      word[ROW_W-1:0] = row;
      word[17+:COL_W] = col;
      word[23+:BANK_W] = bank;
      word[31] = 1'b1;
    end
    return word;
  endfunction

  // Place a FIFO status word, shared by both FIFOs
  function automatic logic [REG_DW-1:0] fifo_status(input logic [FIFO_LEVEL_W-1:0] level,
                                                    input logic full, input logic overflow);
    logic [REG_DW-1:0] word;
    word = '0;
    word[FIFO_LEVEL_W-1:0] = level;
    word[8] = full;
    word[9] = overflow;
    return word;
  endfunction

  // Lay out the head record
  assign head_mask = (2 * REG_DW)'(fifo_head.mask[DATA_W-1:0]);
  assign head0 = head_address(fifo_valid, fifo_head.bank, fifo_head.row, fifo_head.col);
  always_comb begin
    head1 = '0;
    head2 = '0;
    head3 = '0;
    head4 = '0;
    if (fifo_valid) begin
      head1 = head_mask[REG_DW-1:0];
      head2[POP_W-1:0] = fifo_head.popcount;
      head2[8+:PAT_IDX_W] = fifo_head.pattern;
      head2[16+:PC_W] = fifo_head.pc;
      head2[26:25] = fifo_head.fclass;
      head2[27] = fifo_head.parity_err;
      head3 = head_mask[2*REG_DW-1:REG_DW];
      head4[ECC_K-1:0] = fifo_head.mask[CW_W-1:DATA_W];
    end
  end

  // Lay out the head event
  assign syn_head0 = head_address(syn_valid, syn_head.bank, syn_head.row, syn_head.col);
  always_comb begin
    syn_head1 = '0;
    if (syn_valid) begin
      syn_head1[ECC_K-1:0] = syn_head.syndrome;
      syn_head1[9:8] = syn_head.severity;
      syn_head1[10] = syn_head.parity_err;
      syn_head1[12+:PAT_IDX_W] = syn_head.pattern;
      syn_head1[20+:PC_W] = syn_head.pc;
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
          read_data[18]  = fifo_overflow;
        end
        CH_STEPS_LO: read_data = i_steps[31:0];
        CH_STEPS_HI: read_data = steps_hi_r;
        CH_FIFO_STATUS: read_data = fifo_status(fifo_level, !fifo_ready, fifo_overflow);
        CH_FIFO_POP: read_data = '0;
        CH_HEAD0: read_data = head0;
        CH_HEAD1: read_data = head1;
        CH_HEAD2: read_data = head2;
        CH_HEAD3: read_data = head3;
        CH_HEAD4: read_data = head4;
        CH_SYN_STATUS: read_data = fifo_status(syn_level, !syn_ready, syn_overflow);
        CH_SYN_POP: read_data = '0;
        CH_SYN_HEAD0: read_data = syn_head0;
        CH_SYN_HEAD1: read_data = syn_head1;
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
        err_r   <= (offset != CH_FIFO_POP) && (offset != CH_SYN_POP) && (offset != CH_HIST_ADDR);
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
  chan_evt_t kept_evt;
  logic [31:0] kept_count;

  // Keep only the spurious event across a start
  assign kept_evt   = '{spurious: i_evt.spurious, default: 1'b0};
  assign kept_count = 32'(evt_r.spurious);

  a_syn_severity :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_syn_valid |-> (i_syn.severity != SEV_NONE));
  a_syn_counted_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   syn_valid_r |-> (counter_inc[CNT_CORRECTED][0] ^ counter_inc[CNT_UNCORR][0]));
  a_discarded_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) !i_start |=> (discarded_r >= $past(
      discarded_r
  )));
  a_hist_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) hist_done |-> busy_r);
  a_start_keeps_event :
  assert property (@(posedge clk) disable iff (!rst_n) i_start |=> (evt_r == $past(kept_evt)));
  a_start_counts_spurious :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_start |=> (counter_lo[CNT_SPURIOUS] == $past(
      kept_count
  )));
`endif

endmodule
