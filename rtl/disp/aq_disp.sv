// Channel dispatcher

module aq_disp
  import aq_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the enable mask, the mode and the hang limit are used here
    input  cfg_t                                i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                i_start,
    input  logic                                i_abort,
    input  logic      [CHANNELS-1:0]            i_chan_abort,
    output logic      [CHANNELS-1:0]            o_ch_start,
    output logic      [CHANNELS-1:0]            o_ch_abort,
    output logic      [CHANNELS-1:0]            o_ch_isolate,
    output logic      [CHANNELS-1:0]            o_ch_adv_en,
    input  logic      [CHANNELS-1:0]            i_ch_room,
    input  logic      [CHANNELS-1:0]            i_ch_blocked,
    input  logic      [CHANNELS-1:0]            i_ch_pausing,
    input  logic      [CHANNELS-1:0]            i_ch_ana_done,
    input  ch_state_e [CHANNELS-1:0]            i_ch_state,
    input  logic      [CHANNELS-1:0][POP_W-1:0] i_ch_pop,
    output logic                                o_busy,
    output logic                                o_done,
    output logic      [   CNT_W-1:0]            o_gfail
);

  // Limit after an abort with hang_limit at 0, the reset value of HANG
  localparam logic [HANG_W-1:0] ABORT_HANG_LIMIT = HANG_W'(4096);

  logic [CHANNELS-1:0] start_r;
  logic [CHANNELS-1:0] abort_r;
  logic [CHANNELS-1:0] members_r;
  logic [CHANNELS-1:0] seen_running_r;
  logic [CHANNELS-1:0] isolate_r;
  logic [CHANNELS-1:0][HANG_W-1:0] hang_r;
  logic [CHANNELS-1:0] aborted_r;
  logic [CHANNELS-1:0] abort_taken;
  logic [CHANNELS-1:0] limit_on;
  logic hang_off;
  logic [HANG_W-1:0] limit;
  logic [CHANNELS-1:0] running;
  logic [CHANNELS-1:0] active;
  logic [CHANNELS-1:0] waiting;
  logic [CHANNELS-1:0] finished;
  logic advance_r;
  logic busy_r;
  logic done_r;
  logic all_finished;

  assign running = running_of(i_ch_state);
  assign active  = running & members_r & ~isolate_r;

  function automatic logic [CHANNELS-1:0] running_of(input ch_state_e [CHANNELS-1:0] state);
    logic [CHANNELS-1:0] result;
    for (int c = 0; c < CHANNELS; c++) begin
      result[c] = (state[c] == CH_RUNNING);
    end
    return result;
  endfunction

  // Start and abort the enabled channels
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_r   <= '0;
      abort_r   <= '0;
      members_r <= '0;
    end else begin
      start_r <= i_start ? i_cfg.chan_enable : '0;
      abort_r <= ({CHANNELS{i_abort}} | i_chan_abort) & i_cfg.chan_enable;
      if (i_start) begin
        members_r <= i_cfg.chan_enable;
      end
    end
  end

  // Raise the shared enable only when every active channel has room
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      advance_r <= 1'b1;
    end else begin
      advance_r <= ((i_ch_room | ~active) == '1);
    end
  end

  // A channel with room is only waiting for the others, so its hang count holds.
  // The channel without room keeps counting, else a hung port would stall the
  // whole group for ever.
  assign waiting = i_ch_pausing | (i_cfg.lockstep && !advance_r ? i_ch_room : '0);

  // Skip an abort pulse that meets the start pulse, because the channel drops it
  assign abort_taken = abort_r & members_r & ~start_r;

  // Select the hang limit
  assign hang_off = (i_cfg.hang_limit == '0);
  assign limit = hang_off ? ABORT_HANG_LIMIT : i_cfg.hang_limit;
  assign limit_on = hang_off ? aborted_r : '1;

  // Count blocked cycles and isolate at the limit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hang_r    <= '0;
      isolate_r <= '0;
      aborted_r <= '0;
    end else if (i_start) begin
      hang_r    <= '0;
      isolate_r <= '0;
      aborted_r <= '0;
    end else begin
      aborted_r <= aborted_r | abort_taken;
      for (int c = 0; c < CHANNELS; c++) begin
        if (!active[c]) begin
          hang_r[c] <= '0;
        end else if (hang_off && abort_taken[c]) begin
          hang_r[c] <= '0;
        end else if (waiting[c]) begin
          hang_r[c] <= hang_r[c];
        end else if (i_ch_blocked[c]) begin
          hang_r[c] <= hang_r[c] + 1'b1;
          if (limit_on[c] && ((hang_r[c] + 1'b1) == limit)) begin
            isolate_r[c] <= 1'b1;
          end
        end else begin
          hang_r[c] <= '0;
        end
      end
    end
  end

  // Finish once every member has ended and finished its analysis
  assign finished = ~members_r | (seen_running_r & ~running & i_ch_ana_done);
  assign all_finished = (finished == '1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_r         <= 1'b0;
      done_r         <= 1'b0;
      seen_running_r <= '0;
    end else if (i_start) begin
      busy_r         <= 1'b1;
      done_r         <= 1'b0;
      seen_running_r <= '0;
    end else begin
      seen_running_r <= seen_running_r | running;
      done_r         <= busy_r && all_finished && (start_r == '0);
      if (all_finished && (start_r == '0)) begin
        busy_r <= 1'b0;
      end
    end
  end

  aq_disp_reduce u_reduce (
      .clk(clk),
      .rst_n(rst_n),
      .i_clear(i_start),
      .i_pop(i_ch_pop),
      .o_count(o_gfail)
  );

  assign o_ch_start = start_r;
  assign o_ch_abort = abort_r;
  assign o_ch_isolate = isolate_r;
  assign o_ch_adv_en = i_cfg.lockstep ? {CHANNELS{advance_r}} : '1;
  assign o_busy = busy_r;
  assign o_done = done_r;

`ifndef SYNTHESIS
  a_start_only_members :
  assert property (@(posedge clk) disable iff (!rst_n) (o_ch_start & ~i_cfg.chan_enable) == '0);
  a_isolate_only_members :
  assert property (@(posedge clk) disable iff (!rst_n) (o_ch_isolate & ~members_r) == '0);
  a_done_ends_busy :
  assert property (@(posedge clk) disable iff (!rst_n) o_done |-> !o_busy);
  a_done_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) o_done |=> !o_done);
  a_isolate_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      i_start
  ) |-> ($past(
      o_ch_isolate
  ) & ~o_ch_isolate) == '0);

  for (genvar c = 0; c < CHANNELS; c++) begin : g_hang_checks
    a_hang_off_needs_abort :
    assert property (@(posedge clk) disable iff (!rst_n)
                     (hang_off && !aborted_r[c] && !isolate_r[c]) |=> !isolate_r[c]);
    a_abort_clears_count :
    assert property (@(posedge clk) disable iff (!rst_n)
                     (hang_off && abort_taken[c] && !i_start) |=> (hang_r[c] == '0));
    a_abort_count_below_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
                     (hang_off && aborted_r[c] && active[c] && !i_start) |->
                     (hang_r[c] < ABORT_HANG_LIMIT));
    a_abort_isolates_at_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
                     (hang_off && aborted_r[c] && !abort_taken[c] && !i_start && active[c] &&
                      !waiting[c] && i_ch_blocked[c] && (hang_r[c] == ABORT_HANG_LIMIT - 1'b1))
                     |=> isolate_r[c]);
  end
`endif

endmodule
