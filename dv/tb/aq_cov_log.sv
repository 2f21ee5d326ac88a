// Logger cover points

module aq_cov_log
  import aq_pkg::*;
#(
    parameter int unsigned LEVEL_W = $clog2(SYN_FIFO_DEPTH + 1)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    i_start,
    input ch_state_e               i_state,
    input ch_err_e                 i_err,
    input logic                    i_fail_valid,
    input fail_rec_t               i_fail,
    input chan_evt_t               i_evt,
    input logic                    i_fifo_full,
    input logic                    i_dropped,
    input logic                    i_syn_valid,
    input logic                    i_syn_push,
    input logic                    i_syn_pop,
    input logic      [LEVEL_W-1:0] i_syn_level,
    input logic                    i_syn_dropped
);

  covergroup cg_channel with function sample (ch_state_e state, ch_err_e err);
    cp_state: coverpoint state {
      bins idle = {CH_IDLE};
      bins running = {CH_RUNNING};
      bins done = {CH_DONE};
      bins aborted = {CH_ABORTED};
      bins error = {CH_ERROR};
      bins hung = {CH_HUNG};
      bins disabled = {CH_DISABLED};
    }
    cp_err: coverpoint err {
      bins none = {CERR_NONE};
      bins bound = {CERR_BOUND};
      bins read_timeout = {CERR_READ_TIMEOUT};
      bins tag = {CERR_TAG};
      bins hang = {CERR_HANG};
    }
  endgroup

  covergroup cg_events with function sample (chan_evt_t evt, logic fifo_full, logic dropped);
    cp_fifo_full: coverpoint fifo_full {bins full = {1};}
    cp_overflow: coverpoint dropped {bins overflow = {1};}
    cp_broken_pair: coverpoint evt.broken_pair {bins broken = {1};}
    cp_parity: coverpoint evt.parity_err {bins flipped = {1};}
    cp_late: coverpoint evt.late {bins late = {1};}
    cp_spurious: coverpoint evt.spurious {bins spurious = {1};}
    cp_reread: coverpoint evt.reread {bins reread = {1};}
    cp_intermittent: coverpoint evt.intermittent {bins intermittent = {1};}
  endgroup

  covergroup cg_record with function sample (fail_rec_t fail);
    cp_class: coverpoint fail.fclass {
      bins not_classed = {CLS_NONE};
      bins stable = {CLS_STABLE};
      bins intermittent = {CLS_INTERMITTENT};
      bins unclassed = {CLS_UNCLASSED};
    }
  endgroup

  // Events lost at a full FIFO, and those that a start drops on the way in
  covergroup cg_syndrome_drop with function sample (logic at_full, logic at_start);
    cp_full: coverpoint at_full {bins dropped = {1};}
    cp_start: coverpoint at_start {bins dropped = {1};}
  endgroup

  // Level of the FIFO when a pop meets an arriving event
  covergroup cg_syndrome_meet with function sample (logic [LEVEL_W-1:0] level);
    cp_level: coverpoint level {
      bins empty = {0}; bins partial = {[1 : SYN_FIFO_DEPTH - 1]}; bins full = {SYN_FIFO_DEPTH};
    }
  endgroup

  cg_channel channel_cov = new();
  cg_events events_cov = new();
  cg_record record_cov = new();
  cg_syndrome_drop syndrome_drop_cov = new();
  cg_syndrome_meet syndrome_meet_cov = new();

  // Sample through arguments, because Verilator resolves a covergroup's own signal references
  // to one instance of the module and would count that instance for every channel
  always @(posedge clk) begin
    if (rst_n) begin
      channel_cov.sample(i_state, i_err);
      events_cov.sample(i_evt, i_fifo_full, i_dropped);
      if (i_fail_valid) record_cov.sample(i_fail);
      syndrome_drop_cov.sample(i_syn_dropped && !i_start, i_start && (i_syn_valid || i_syn_push));
      if (i_syn_push && i_syn_pop && !i_start) syndrome_meet_cov.sample(i_syn_level);
    end
  end

endmodule

bind aq_log aq_cov_log u_cov_log (
    .clk          (clk),
    .rst_n        (rst_n),
    .i_start      (i_start),
    .i_state      (i_state),
    .i_err        (i_err),
    .i_fail_valid (i_fail_valid),
    .i_fail       (i_fail),
    .i_evt        (i_evt),
    .i_fifo_full  (!fifo_ready),
    .i_dropped    (dropped),
    .i_syn_valid  (i_syn_valid),
    .i_syn_push   (syn_valid_r),
    .i_syn_pop    (syn_pop),
    .i_syn_level  (syn_level),
    .i_syn_dropped(syn_dropped)
);
