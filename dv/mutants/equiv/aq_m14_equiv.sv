// Multiplier overflow reset value miter

module aq_m14_equiv
  import aq_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  i_start,
    input logic [   BOUND_W-1:0] i_init,
    input logic [   BOUND_W-1:0] i_a,
    input logic [LOOP_CNT_W-1:0] i_b
);

  logic gold_busy;
  logic gold_done;
  logic [BOUND_W-1:0] gold_result;
  logic gold_overflow;
  logic mutant_busy;
  logic mutant_done;
  logic [BOUND_W-1:0] mutant_result;
  logic mutant_overflow;
  logic reset_seen_r = 1'b0;
  logic checking;

  aq_prog_mul #(
      .A_W(BOUND_W),
      .B_W(LOOP_CNT_W)
  ) u_gold (
      .clk       (clk),
      .rst_n     (rst_n),
      .i_start   (i_start),
      .i_init    (i_init),
      .i_a       (i_a),
      .i_b       (i_b),
      .o_busy    (gold_busy),
      .o_done    (gold_done),
      .o_result  (gold_result),
      .o_overflow(gold_overflow)
  );

  aq_prog_mul_mutant #(
      .A_W(BOUND_W),
      .B_W(LOOP_CNT_W)
  ) u_mutant (
      .clk       (clk),
      .rst_n     (rst_n),
      .i_start   (i_start),
      .i_init    (i_init),
      .i_a       (i_a),
      .i_b       (i_b),
      .o_busy    (mutant_busy),
      .o_done    (mutant_done),
      .o_result  (mutant_result),
      .o_overflow(mutant_overflow)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen_r <= 1'b1;
    end
  end

  assign checking = reset_seen_r && rst_n;

  // Start in reset, as every user of the multiplier does
  m_reset_first :
  assume property (@(posedge clk) reset_seen_r || !rst_n);

  // The checker reads the flag only together with done, so the two must agree there
  a_same_done :
  assert property (@(posedge clk) !checking || ((gold_done == mutant_done)
                   && (gold_busy == mutant_busy) && (gold_result == mutant_result)));
  a_same_overflow_at_done :
  assert property (@(posedge clk) !checking || !gold_done || (gold_overflow == mutant_overflow));

  // Tie the rest of the state together, so the induction holds
  a_help_state :
  assert property (@(posedge clk) !checking || ((u_gold.busy_r == u_mutant.busy_r)
                   && (u_gold.done_r == u_mutant.done_r) && (u_gold.a_r == u_mutant.a_r)
                   && (u_gold.a_lost_r == u_mutant.a_lost_r) && (u_gold.b_r == u_mutant.b_r)
                   && (u_gold.lo_r == u_mutant.lo_r) && (u_gold.hi_r == u_mutant.hi_r)
                   && (u_gold.carry_r == u_mutant.carry_r)
                   && (u_gold.hi_addend_r == u_mutant.hi_addend_r)
                   && (u_gold.hi_pending_r == u_mutant.hi_pending_r)));
  a_help_differ_idle :
  assert property (@(posedge clk) !checking || (u_gold.overflow_r == u_mutant.overflow_r)
                   || (!u_gold.busy_r && !u_gold.done_r && !u_gold.hi_pending_r));

endmodule
