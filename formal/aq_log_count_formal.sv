// Logger counter harness

module aq_log_count_formal
  import aq_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  i_start,
    input logic                  i_fail_valid,
    input logic      [POP_W-1:0] i_popcount,
    input chan_evt_t             i_evt,
    input logic                  i_syn_valid,
    input sev_e                  i_syn_severity,
    input logic                  i_rbus_valid,
    input logic                  i_rbus_write,
    input logic      [      7:0] i_rbus_addr
);

  localparam int unsigned COUNTERS = 12;
  localparam int unsigned SPURIOUS = 4;
  localparam int unsigned DROPPED = 6;
  localparam int unsigned CORRECTED = 9;
  localparam int unsigned UNCORRECTABLE = 10;
  localparam int unsigned SYN_DROPPED = 11;
  localparam int unsigned TOTAL_W = 64;
  localparam int unsigned LEVEL_W = $clog2(FAIL_FIFO_DEPTH + 1);

  cfg_t cfg;
  fail_rec_t fail;
  syn_evt_t syn;
  rbus_req_t rbus;
  rbus_rsp_t rsp;

  logic reset_seen_r = 1'b0;
  logic checking;
  logic [COUNTERS-1:0][TOTAL_W-1:0] presented_r;
  logic [COUNTERS-1:0][POP_W-1:0] event_inc;
  logic [COUNTERS-1:0][POP_W-1:0] pending_r;
  logic [COUNTERS-1:0][TOTAL_W-1:0] counted;
  logic [COUNTERS-1:0][31:0] high_r;
  logic fail_r;
  logic [LEVEL_W-1:0] level_r;
  logic full;
  logic syn_r;
  logic [LEVEL_W-1:0] syn_level_r;
  logic syn_full;
  logic take;
  logic pop;
  logic syn_pop;
  logic fail_counter_read;
  logic syn_counter_read;
  logic counter_read;
  logic [3:0] counter_index;
  logic took_r;
  logic expect_r;
  logic [31:0] expected_r;

  always_comb begin
    cfg = '0;
    fail = '0;
    fail.popcount = i_popcount;
    syn = '0;
    syn.severity = i_syn_severity;
    rbus = '0;
    rbus.valid = i_rbus_valid;
    rbus.write = i_rbus_write;
    rbus.addr = i_rbus_addr;
  end

  aq_log u_log (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_cfg       (cfg),
      .i_start     (i_start),
      .i_fail_valid(i_fail_valid),
      .i_fail      (fail),
      .i_evt       (i_evt),
      .i_state     (CH_IDLE),
      .i_err       (CERR_NONE),
      .i_steps     ('0),
      .i_isolated  (1'b0),
      .i_discard   ('0),
      .i_syn_valid (i_syn_valid),
      .i_syn       (syn),
      .i_rbus      (rbus),
      .o_rbus      (rsp)
  );

  // Mirror both FIFO levels from the ports, to count the drops
  assign take = i_rbus_valid && !rsp.ready;
  assign pop = take && i_rbus_write && (i_rbus_addr == CH_FIFO_POP) && (level_r != '0);
  assign full = level_r == LEVEL_W'(FAIL_FIFO_DEPTH);
  assign syn_pop = take && i_rbus_write && (i_rbus_addr == CH_SYN_POP) && (syn_level_r != '0);
  assign syn_full = syn_level_r == LEVEL_W'(SYN_FIFO_DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      fail_r  <= 1'b0;
      level_r <= '0;
    end else begin
      fail_r <= i_fail_valid;
      if (fail_r && !full && !pop) begin
        level_r <= level_r + 1'b1;
      end else if (pop && !(fail_r && !full)) begin
        level_r <= level_r - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      syn_r <= 1'b0;
      syn_level_r <= '0;
    end else begin
      syn_r <= i_syn_valid;
      if (syn_r && !syn_full && !syn_pop) begin
        syn_level_r <= syn_level_r + 1'b1;
      end else if (syn_pop && !(syn_r && !syn_full)) begin
        syn_level_r <= syn_level_r - 1'b1;
      end
    end
  end

  // Sort the presented events by counter
  always_comb begin
    event_inc = '0;
    event_inc[0] = POP_W'(i_fail_valid);
    event_inc[1] = i_fail_valid ? i_popcount : '0;
    event_inc[2] = POP_W'(i_evt.parity_err);
    event_inc[3] = POP_W'(i_evt.late);
    event_inc[4] = POP_W'(i_evt.spurious);
    event_inc[5] = POP_W'(i_evt.broken_pair);
    event_inc[7] = POP_W'(i_evt.intermittent);
    event_inc[8] = POP_W'(i_evt.reread);
    event_inc[CORRECTED] = POP_W'(i_syn_valid && (i_syn_severity == SEV_CORRECTED));
    event_inc[UNCORRECTABLE] = POP_W'(i_syn_valid && i_syn_severity[1]);
  end

  // Count every event presented since reset or start, and the ones still in the input register.
  // A start keeps the spurious event in the input register and the one presented in its cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      presented_r <= '0;
      pending_r   <= '0;
    end else if (i_start) begin
      presented_r <= '0;
      pending_r <= '0;
      presented_r[SPURIOUS] <= TOTAL_W'(pending_r[SPURIOUS]) + TOTAL_W'(event_inc[SPURIOUS]);
      pending_r[SPURIOUS] <= event_inc[SPURIOUS];
    end else begin
      for (int k = 0; k < COUNTERS; k++) begin
        presented_r[k] <= presented_r[k] + TOTAL_W'(event_inc[k]);
        pending_r[k]   <= event_inc[k];
      end
      presented_r[DROPPED] <= presented_r[DROPPED] + TOTAL_W'(fail_r && full);
      pending_r[DROPPED] <= '0;
      presented_r[SYN_DROPPED] <= presented_r[SYN_DROPPED] + TOTAL_W'(syn_r && syn_full);
      pending_r[SYN_DROPPED] <= '0;
    end
  end

  always_comb begin
    for (int k = 0; k < COUNTERS; k++) begin
      counted[k] = presented_r[k] - TOTAL_W'(pending_r[k]);
    end
  end

  // Predict the answer of a counter read: the low half now, the high half of the last low read
  assign fail_counter_read = (i_rbus_addr >= CH_FAIL_WORDS_LO) && (i_rbus_addr <= CH_REREADS_HI);
  assign syn_counter_read = (i_rbus_addr >= CH_CORRECTED_LO) && (i_rbus_addr <= CH_SYN_DROPPED_HI);
  assign counter_read = take && !i_rbus_write && (fail_counter_read || syn_counter_read)
                      && (i_rbus_addr[1:0] == 2'b00);
  assign counter_index = syn_counter_read
                       ? 4'(CORRECTED) + 4'((i_rbus_addr - CH_CORRECTED_LO) >> 3)
                       : 4'((i_rbus_addr - CH_FAIL_WORDS_LO) >> 3);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      took_r     <= 1'b0;
      expect_r   <= 1'b0;
      expected_r <= '0;
    end else begin
      took_r <= take;
      expect_r <= counter_read;
      expected_r <= i_rbus_addr[2] ? high_r[counter_index] : counted[counter_index][31:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      high_r <= '0;
    end else if (counter_read && !i_rbus_addr[2]) begin
      high_r[counter_index] <= counted[counter_index][63:32];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen_r <= 1'b1;
    end
  end

  assign checking = reset_seen_r && rst_n;

`ifdef FORMAL
`define AQ_LOG_COUNTER(k) u_log.g_counter[k].g_single.u_counter
`define AQ_LOG_WIDE u_log.g_counter[1].g_wide.u_counter
`define AQ_LOG_FAIL_FIFO u_log.u_fifo.u_fifo
`define AQ_LOG_SYN_FIFO u_log.u_syn_fifo.u_fifo
  logic [COUNTERS-1:0][TOTAL_W-1:0] total;
  logic [COUNTERS-1:0][31:0] snap;
  logic [COUNTERS-1:0] carry_settled;
  logic [1:0][LEVEL_W-1:0] mirror_level;
  logic [1:0][LEVEL_W-1:0] fifo_level;
  logic [1:0][LEVEL_W-1:0] ram_count;
  logic [1:0] prefetch;
  logic [1:0][1:0] head_count;

  // Gather each counter's halves, carry in flight and snapshot
  always_comb begin
    total[1] = {`AQ_LOG_WIDE.hi_r, `AQ_LOG_WIDE.lo_r} + {31'b0, `AQ_LOG_WIDE.carry_r, 32'b0};
    snap[1] = `AQ_LOG_WIDE.snap_r;
    carry_settled[1] = !`AQ_LOG_WIDE.carry_r || (`AQ_LOG_WIDE.lo_r < 32'(1 << POP_W));
  end

  for (genvar k = 0; k < COUNTERS; k++) begin : g_gather
    if (k != 1) begin : g_single
      assign total[k] = {`AQ_LOG_COUNTER(k).hi_r, `AQ_LOG_COUNTER(k).lo_r}
                      + {31'b0, `AQ_LOG_COUNTER(k).carry_r, 32'b0};
      assign snap[k] = `AQ_LOG_COUNTER(k).snap_r;
      assign carry_settled[k] = !`AQ_LOG_COUNTER(k).carry_r || (`AQ_LOG_COUNTER(k).lo_r == '0);
    end
  end

  // Gather the state of both FIFOs, the fail FIFO first
  assign mirror_level = {syn_level_r, level_r};
  assign fifo_level = {`AQ_LOG_SYN_FIFO.level_r, `AQ_LOG_FAIL_FIFO.level_r};
  assign ram_count = {`AQ_LOG_SYN_FIFO.ram_count_r, `AQ_LOG_FAIL_FIFO.ram_count_r};
  assign prefetch = {`AQ_LOG_SYN_FIFO.pending_r, `AQ_LOG_FAIL_FIFO.pending_r};
  assign head_count = {`AQ_LOG_SYN_FIFO.head_count_r, `AQ_LOG_FAIL_FIFO.head_count_r};

  // Start in reset and keep the histogram window out, because its reads hold the bus
  m_reset_first :
  assume property (@(posedge clk) reset_seen_r || !rst_n);
  m_no_hist_read :
  assume property (@(posedge clk) !i_rbus_valid || i_rbus_write || (i_rbus_addr != CH_HIST_DATA));

  // Every counter read answers with the count of the events presented
  a_counter_read :
  assert property (@(posedge clk) !checking || !expect_r
                   || (rsp.ready && !rsp.err && (rsp.rdata == expected_r)));

  // Tie the counters and the FIFOs to the reference, so the induction holds
  for (genvar k = 0; k < COUNTERS; k++) begin : g_help
    a_help_total :
    assert property (@(posedge clk) !checking || (total[k] == counted[k]));
    a_help_snap :
    assert property (@(posedge clk) !checking || (snap[k] == high_r[k]));
    a_help_carry :
    assert property (@(posedge clk) !checking || carry_settled[k]);
  end
  a_help_fail :
  assert property (@(posedge clk) !checking || (u_log.rec_valid_r == fail_r));
  a_help_popcount :
  assert property (@(posedge clk) !checking || !fail_r
                   || (u_log.rec_r.popcount == pending_r[1]));
  a_help_events :
  assert property (@(posedge clk) !checking || (u_log.evt_r == {pending_r[2][0],
                   pending_r[3][0], pending_r[4][0], pending_r[5][0], pending_r[8][0],
                   pending_r[7][0]}));
  a_help_syn :
  assert property (@(posedge clk) !checking || (u_log.syn_valid_r == syn_r));
  a_help_severity :
  assert property (@(posedge clk) !checking || !syn_r
                   || (((u_log.syn_r.severity == SEV_CORRECTED) == pending_r[CORRECTED][0])
                   && (u_log.syn_r.severity[1] == pending_r[UNCORRECTABLE][0])));
  for (genvar f = 0; f < 2; f++) begin : g_help_fifo
    a_help_level :
    assert property (@(posedge clk) !checking || (fifo_level[f] == mirror_level[f]));
    a_help_level_bound :
    assert property (@(posedge clk) !checking
                     || (mirror_level[f] <= LEVEL_W'((f == 0) ? FAIL_FIFO_DEPTH : SYN_FIFO_DEPTH)));
    a_help_fifo_sum :
    assert property (@(posedge clk) !checking || (fifo_level[f] == ram_count[f]
                     + LEVEL_W'(prefetch[f]) + LEVEL_W'(head_count[f]))
                     && (ram_count[f] <= mirror_level[f]));
    a_help_head :
    assert property (@(posedge clk) !checking || ((head_count[f] <= 2'd2)
                     && ((head_count[f] != '0) == (mirror_level[f] != '0))));
    a_help_prefetch :
    assert property (@(posedge clk) !checking || ((3'(head_count[f]) + 3'(prefetch[f]) <= 3'd2)
                     && ((ram_count[f] == '0) || (3'(head_count[f]) + 3'(prefetch[f]) == 3'd2))));
  end
  a_help_bus :
  assert property (@(posedge clk) !checking || (!u_log.busy_r && (rsp.ready == took_r)));
`undef AQ_LOG_COUNTER
`undef AQ_LOG_WIDE
`undef AQ_LOG_FAIL_FIFO
`undef AQ_LOG_SYN_FIFO
`else
  // Concurrent form for simulation
  a_counter_read :
  assert property (@(posedge clk) disable iff (!checking)
                   counter_read |=> (rsp.ready && !rsp.err && (rsp.rdata == expected_r)));
`endif

endmodule
