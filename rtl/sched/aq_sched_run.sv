// Test run state and closing

module aq_sched_run
  import aq_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic i_start,
    input  logic i_abort,
    input  logic i_stop,
    input  logic i_isolate,
    input  logic i_quiet_done,
    input  logic i_lanes_empty,
    input  logic i_head_valid,
    input  logic i_head_end,
    input  logic i_any_open,
    input  logic i_all_pre_ok_next,
    input  logic i_all_act_ok_next,
    input  logic i_rfc_ok_next,
    input  logic i_gap_ok,
    output logic o_active,
    output logic o_stopped,
    output logic o_abort,
    output logic o_closing,
    output logic o_close_begin,
    output logic o_close_prea,
    output logic o_ended,
    output logic o_aborted
);

  logic running_r;
  logic ended_r;
  logic aborted_r;
  logic abort_r;
  logic stop_r;
  logic closing_r;
  logic isolated_r;
  logic close_done;
  logic end_now;

  // Decisions see an isolation from the next cycle through stop_r. A decision
  // loaded in the first cycle is withdrawn with the lane registers, which
  // take i_isolate directly.
  assign o_stopped = stop_r || i_stop;
  assign o_active = running_r && !ended_r && !aborted_r && !closing_r;
  assign o_abort = abort_r;
  assign o_closing = closing_r;

  // Close after the end marker, after an abort once the window is dropped, or
  // after a comparator stop once the presented commands are accepted
  assign o_close_begin = o_active && !isolated_r &&
                         ((stop_r || i_stop) ? i_lanes_empty :
                          (i_quiet_done && (abort_r ? !i_head_valid :
                                                      (i_head_valid && i_head_end))));

  assign o_close_prea = closing_r && !isolated_r && i_any_open && i_lanes_empty &&
                        i_all_pre_ok_next && i_rfc_ok_next && i_gap_ok;
  // An isolated test never ends, so the end waits for i_isolate directly
  assign close_done = closing_r && !i_isolate && !isolated_r && !i_any_open && i_lanes_empty &&
                      i_all_act_ok_next && i_rfc_ok_next;
  assign end_now = !(abort_r || i_abort || stop_r || i_stop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_r  <= 1'b0;
      ended_r    <= 1'b0;
      aborted_r  <= 1'b0;
      abort_r    <= 1'b0;
      stop_r     <= 1'b0;
      closing_r  <= 1'b0;
      isolated_r <= 1'b0;
    end else if (i_start) begin
      running_r  <= 1'b1;
      ended_r    <= 1'b0;
      aborted_r  <= 1'b0;
      abort_r    <= 1'b0;
      stop_r     <= 1'b0;
      closing_r  <= 1'b0;
      isolated_r <= 1'b0;
    end else begin
      if (i_stop || i_isolate) begin
        stop_r <= 1'b1;
      end
      if (i_isolate) begin
        isolated_r <= 1'b1;
      end
      if (i_abort && running_r && !ended_r && !aborted_r) begin
        abort_r <= 1'b1;
      end
      if (o_close_begin) begin
        closing_r <= 1'b1;
      end
      if (close_done) begin
        closing_r <= 1'b0;
        ended_r   <= end_now;
        aborted_r <= !end_now;
      end
    end
  end

  assign o_ended   = ended_r && rst_n;
  assign o_aborted = aborted_r && rst_n;

`ifndef SYNTHESIS
  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) !(ended_r && aborted_r));
  a_isolated_never_ends :
  assert property (@(posedge clk) disable iff (!rst_n || i_start) isolated_r |=> !$rose(
      ended_r
  ) && !$rose(
      aborted_r
  ));
  a_isolated_stops :
  assert property (@(posedge clk) disable iff (!rst_n) isolated_r |-> stop_r && o_stopped);
  a_isolate_registered :
  assert property (@(posedge clk) disable iff (!rst_n || i_start) i_isolate |=> isolated_r);
`endif

endmodule
