// Analyzer input path proof harness

module aq_ra_input_formal
  import aq_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    i_start,
    input bank_used_t [ BANKS-1:0] i_seed,
    input logic                    i_fail_valid,
    input fail_rec_t               i_fail,
    input logic                    i_finalize,
    input logic                    i_complete,
    input logic       [BANK_W-1:0] i_alloc_bank,
    input rbus_req_t               i_rbus
);

  // Counts are compared modulo 2^TALLY_W, above the 129 fails the path can hold
  localparam int unsigned TALLY_W = 8;
  localparam int unsigned HEAD_DEPTH = 2;

  `include "formal/aq_ra_formal_instance.svh"

  logic push;
  logic analyzed;
  logic dropped;
  logic stage_a;
  logic [TALLY_W-1:0] presented_r;
  logic [TALLY_W-1:0] counted;
  logic [TALLY_W-1:0] in_flight;

  // Tie the configuration to zero, a bypass test
  assign cfg  = '0;

  // Count the fails presented since reset or start
  assign push = i_fail_valid && !i_start;

  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      presented_r <= '0;
    end else if (push) begin
      presented_r <= presented_r + 1'b1;
    end
  end

  // Read the outcome pulses, the counters and the fail held in stage A
  assign analyzed  = u_ra.analyzed;
  assign dropped   = u_ra.dropped;
  assign stage_a   = u_ra.u_front.a_valid_r;
  assign counted   = TALLY_W'(u_ra.u_analyzed.lo_r) + TALLY_W'(u_ra.u_dropped.lo_r);
  assign in_flight = TALLY_W'(level) + TALLY_W'(stage_a);

`ifdef FORMAL
  `include "formal/aq_ra_formal_assume.svh"

  // Keep fails out of the start cycle
  m_no_fail_at_start :
  assume property (@(posedge clk) !(i_fail_valid && i_start));

  // Every fail is counted once, or is still in the FIFO or stage A
  a_accounted :
  assert property (@(posedge clk) !checking || (presented_r - counted == in_flight));
  a_level_max :
  assert property (@(posedge clk) !checking || (level <= ANA_LEVEL_W'(ANA_FIFO_DEPTH)));
  a_one_outcome :
  assert property (@(posedge clk) !checking || !(analyzed && dropped));
  a_outcome_from_a :
  assert property (@(posedge clk) !checking || !(analyzed || dropped) || stage_a);

  // Tie the FIFO's level to its parts, so the induction holds
  a_help_level :
  assert property (@(posedge clk) !checking || (u_ra.u_fifo.level_r ==
                   u_ra.u_fifo.ram_count_r + ANA_LEVEL_W'(u_ra.u_fifo.pending_r) +
                   ANA_LEVEL_W'(u_ra.u_fifo.head_count_r)));
  a_help_ram :
  assert property (@(posedge clk) !checking ||
                   (u_ra.u_fifo.ram_count_r <= ANA_LEVEL_W'(ANA_FIFO_DEPTH)));
  a_help_head :
  assert property (@(posedge clk) !checking || (u_ra.u_fifo.head_count_r <= 2'(HEAD_DEPTH)));
  a_help_head_room :
  assert property (@(posedge clk) !checking ||
                   ((2'(u_ra.u_fifo.pending_r) + u_ra.u_fifo.head_count_r) <= 2'(HEAD_DEPTH)));

  // Hold the latched test mode at bypass, which is all a zero configuration can start
  a_help_bypass :
  assert property (@(posedge clk) !checking || !u_ra.ecc_test_r);
`else
  a_accounted :
  assert property (@(posedge clk) disable iff (!rst_n) presented_r - counted == in_flight);
  a_drained :
  assert property (@(posedge clk) disable iff (!rst_n || i_start)
                   ((level == '0) && !stage_a) |-> (presented_r == counted));
  a_level_max :
  assert property (@(posedge clk) disable iff (!rst_n) level <= ANA_LEVEL_W'(ANA_FIFO_DEPTH));
  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) (analyzed || dropped) |->
                   (stage_a && (analyzed != dropped)));
  a_counted_next :
  assert property (@(posedge clk) disable iff (!rst_n || i_start)
                   (analyzed || dropped) |=> (counted == $past(
      counted
  ) + 1'b1));
`endif

endmodule
