// Logger cover points

module aq_cov_log
  import aq_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input ch_state_e i_state,
    input ch_err_e   i_err,
    input logic      i_fail_valid,
    input fail_rec_t i_fail,
    input chan_evt_t i_evt,
    input logic      i_fifo_full,
    input logic      i_dropped
);

  covergroup cg_channel @(posedge clk iff rst_n);
    cp_state: coverpoint i_state {
      bins idle = {CH_IDLE};
      bins running = {CH_RUNNING};
      bins done = {CH_DONE};
      bins aborted = {CH_ABORTED};
      bins error = {CH_ERROR};
      bins hung = {CH_HUNG};
      bins disabled = {CH_DISABLED};
    }
    cp_err: coverpoint i_err {
      bins none = {CERR_NONE};
      bins bound = {CERR_BOUND};
      bins read_timeout = {CERR_READ_TIMEOUT};
      bins tag = {CERR_TAG};
      bins hang = {CERR_HANG};
    }
  endgroup

  covergroup cg_events @(posedge clk iff rst_n);
    cp_fifo_full: coverpoint i_fifo_full {bins full = {1};}
    cp_overflow: coverpoint i_dropped {bins overflow = {1};}
    cp_broken_pair: coverpoint i_evt.broken_pair {bins broken = {1};}
    cp_parity: coverpoint i_evt.parity_err {bins flipped = {1};}
    cp_late: coverpoint i_evt.late {bins late = {1};}
    cp_spurious: coverpoint i_evt.spurious {bins spurious = {1};}
    cp_reread: coverpoint i_evt.reread {bins reread = {1};}
    cp_intermittent: coverpoint i_evt.intermittent {bins intermittent = {1};}
  endgroup

  covergroup cg_record @(posedge clk iff (rst_n && i_fail_valid));
    cp_class: coverpoint i_fail.fclass {
      bins not_classed = {CLS_NONE};
      bins stable = {CLS_STABLE};
      bins intermittent = {CLS_INTERMITTENT};
      bins unclassed = {CLS_UNCLASSED};
    }
  endgroup

  cg_channel channel_cov = new();
  cg_events events_cov = new();
  cg_record record_cov = new();

endmodule

bind aq_log aq_cov_log u_cov_log (
    .clk         (clk),
    .rst_n       (rst_n),
    .i_state     (i_state),
    .i_err       (i_err),
    .i_fail_valid(i_fail_valid),
    .i_fail      (i_fail),
    .i_evt       (i_evt),
    .i_fifo_full (!fifo_ready),
    .i_dropped   (dropped)
);
