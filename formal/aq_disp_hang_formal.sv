// Dispatcher hang isolation harness

module aq_disp_hang_formal
  import aq_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic      [CHANNELS-1:0] i_chan_enable,
    input logic                     i_lockstep,
    input logic      [  HANG_W-1:0] i_hang_limit,
    input logic                     i_start,
    input logic                     i_abort,
    input logic      [CHANNELS-1:0] i_chan_abort,
    input logic      [CHANNELS-1:0] i_ch_room,
    input logic      [CHANNELS-1:0] i_ch_blocked,
    input logic      [CHANNELS-1:0] i_ch_pausing,
    input logic      [CHANNELS-1:0] i_ch_ana_done,
    input ch_state_e [CHANNELS-1:0] i_ch_state
);

  cfg_t cfg;
  logic [CHANNELS-1:0] ch_start;
  logic [CHANNELS-1:0] ch_abort;
  logic [CHANNELS-1:0] ch_isolate;
  logic [CHANNELS-1:0] ch_adv_en;
  logic busy;
  logic done;
  logic [CNT_W-1:0] gfail;

  logic [CHANNELS-1:0] member_r;
  logic [CHANNELS-1:0] start_pulse_r;
  logic [CHANNELS-1:0] abort_pulse_r;
  logic [CHANNELS-1:0] aborted_r;
  logic [CHANNELS-1:0] abort_taken;
  logic [CHANNELS-1:0] active;
  logic [CHANNELS-1:0] waiting;
  logic [CHANNELS-1:0] restarts;
  logic [CHANNELS-1:0] counts;
  logic [CHANNELS-1:0] reaches;
  logic [CHANNELS-1:0][HANG_W-1:0] blocked_r;
  logic [CHANNELS-1:0] expect_isolate_r;
  logic hang_off;

  always_comb begin
    cfg = '0;
    cfg.chan_enable = i_chan_enable;
    cfg.lockstep = i_lockstep;
    cfg.hang_limit = i_hang_limit;
  end

  aq_disp u_disp (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_cfg        (cfg),
      .i_start      (i_start),
      .i_abort      (i_abort),
      .i_chan_abort (i_chan_abort),
      .o_ch_start   (ch_start),
      .o_ch_abort   (ch_abort),
      .o_ch_isolate (ch_isolate),
      .o_ch_adv_en  (ch_adv_en),
      .i_ch_room    (i_ch_room),
      .i_ch_blocked (i_ch_blocked),
      .i_ch_pausing (i_ch_pausing),
      .i_ch_ana_done(i_ch_ana_done),
      .i_ch_state   (i_ch_state),
      .i_ch_pop     ('0),
      .o_busy       (busy),
      .o_done       (done),
      .o_gfail      (gfail)
  );

  // Record the members at the start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      member_r <= '0;
    end else if (i_start) begin
      member_r <= i_chan_enable;
    end
  end

  // Predict the start and abort pulses from the requests
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_pulse_r <= '0;
      abort_pulse_r <= '0;
    end else begin
      start_pulse_r <= i_start ? i_chan_enable : '0;
      abort_pulse_r <= ({CHANNELS{i_abort}} | i_chan_abort) & i_chan_enable;
    end
  end

  // Note the members aborted since the start, leaving out an abort that meets the start pulse
  assign abort_taken = abort_pulse_r & member_r & ~start_pulse_r;

  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      aborted_r <= '0;
    end else begin
      aborted_r <= aborted_r | abort_taken;
    end
  end

  // Classify each channel from its port signals
  assign hang_off = (i_hang_limit == '0);

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      active[c]   = member_r[c] && (i_ch_state[c] == CH_RUNNING) && !ch_isolate[c];
      waiting[c]  = i_ch_pausing[c] || (i_lockstep && !ch_adv_en[c] && i_ch_room[c]);
      restarts[c] = active[c] && hang_off && abort_taken[c];
      counts[c]   = active[c] && !restarts[c] && !waiting[c] && i_ch_blocked[c];
      if (!hang_off) begin
        reaches[c] = counts[c] && (blocked_r[c] + 1'b1 == i_hang_limit);
      end else begin
        reaches[c] = counts[c] && aborted_r[c] && (blocked_r[c] == HANG_W'(4095));
      end
    end
  end

  // Count blocked cycles that are not waits, from 0 again at an abort while HANG is 0
  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      blocked_r        <= '0;
      expect_isolate_r <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (counts[c]) begin
          blocked_r[c] <= blocked_r[c] + 1'b1;
        end else if (!active[c] || !waiting[c] || restarts[c]) begin
          blocked_r[c] <= '0;
        end
      end
      expect_isolate_r <= expect_isolate_r | reaches;
    end
  end

`ifdef FORMAL
  logic reset_seen_r = 1'b0;
  logic checking;
  logic [CHANNELS-1:0] chan_enable_r;
  logic lockstep_r;
  logic [HANG_W-1:0] hang_limit_r;
  logic cfg_stable;
  logic [CHANNELS-1:0] isolate_rise;
  logic [CHANNELS-1:0] isolate_prev_r;
  logic start_prev_r;
  logic [CHANNELS-1:0] counted_prev_r;

  // Start from reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen_r <= 1'b1;
    end
  end

  assign checking = reset_seen_r && rst_n;

  // Hold the configuration, which is locked while the engine runs
  always_ff @(posedge clk) begin
    chan_enable_r <= i_chan_enable;
    lockstep_r    <= i_lockstep;
    hang_limit_r  <= i_hang_limit;
  end

  assign cfg_stable = (i_chan_enable == chan_enable_r) && (i_lockstep == lockstep_r)
      && (i_hang_limit == hang_limit_r);

  // Remember the previous cycle for the rising edge
  always_ff @(posedge clk) begin
    isolate_prev_r <= ch_isolate;
    start_prev_r   <= i_start;
    counted_prev_r <= reaches;
  end

  assign isolate_rise = ch_isolate & ~isolate_prev_r & {CHANNELS{!start_prev_r}};

  m_reset_first :
  assume property (@(posedge clk) reset_seen_r || !rst_n);
  m_cfg_stable :
  assume property (@(posedge clk) !checking || cfg_stable);

  // Isolation follows the limit of blocked cycles, and nothing else
  a_isolate_exact :
  assert property (@(posedge clk) !checking || (ch_isolate == expect_isolate_r));
  a_isolate_rise_blocked :
  assert property (@(posedge clk) !checking || ((isolate_rise & ~counted_prev_r) == '0));
  a_hang_off_needs_abort :
  assert property (@(posedge clk) !checking || !hang_off || ((ch_isolate & ~aborted_r) == '0));

  // Pulse the starts and aborts a cycle after their requests
  a_start_pulse :
  assert property (@(posedge clk) !checking || (ch_start == start_pulse_r));
  a_abort_pulse :
  assert property (@(posedge clk) !checking || (ch_abort == abort_pulse_r));

  // Match the counters and abort flags, so the induction holds
  a_help_count :
  assert property (@(posedge clk) !checking || (u_disp.hang_r == blocked_r));
  a_help_members :
  assert property (@(posedge clk) !checking || (u_disp.members_r == member_r));
  a_help_aborted :
  assert property (@(posedge clk) !checking || (u_disp.aborted_r == aborted_r));
`else
  a_isolate_exact :
  assert property (@(posedge clk) disable iff (!rst_n) ch_isolate == expect_isolate_r);
  a_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ch_start == start_pulse_r);
  a_abort_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ch_abort == abort_pulse_r);
  for (genvar c = 0; c < CHANNELS; c++) begin : g_channel
    a_isolate_rise_blocked :
    assert property (@(posedge clk) disable iff (!rst_n)
                     (!i_start && !ch_isolate[c]) ##1 ch_isolate[c] |-> $past(
        reaches[c]
    ));
    a_isolate_at_limit :
    assert property (@(posedge clk) disable iff (!rst_n || i_start) reaches[c] |=> ch_isolate[c]);
    a_hang_off_needs_abort :
    assert property (@(posedge clk) disable iff (!rst_n)
                     (hang_off && !aborted_r[c] && !ch_isolate[c]) |=> !ch_isolate[c]);
  end
`endif

endmodule
