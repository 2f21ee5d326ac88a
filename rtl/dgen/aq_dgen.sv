// Data background generator

module aq_dgen
  import aq_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    // Only the true/complement map of the configuration is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t     i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     i_flush,
    input  logic     i_op_valid,
    output logic     o_op_ready,
    input  gen_op_t  i_op,
    output logic     o_op_valid,
    input  logic     i_op_ready,
    output chan_op_t o_op
);

  logic                valid_r;
  logic                running_r;
  chan_op_t            op_r;
  chan_op_t            op_nxt;
  logic                take;
  logic                word_tc;
  logic     [CW_W-1:0] bit_tc;
  logic     [CW_W-1:0] pattern_data;

  // Per-bit part of the true/complement map, check bits included
  always_comb begin
    for (int b = 0; b < CW_W; b++) begin
      bit_tc[b] = ^(TC_BIT_W'(b) & i_cfg.tc.bit_mask);
    end
  end

  // Row and column part, the same for every bit
  assign word_tc = ^(i_op.prow & i_cfg.tc.row_mask) ^ ^(i_op.pcol & i_cfg.tc.col_mask)
      ^ i_cfg.tc.invert;
  assign pattern_data = {CW_W{i_op.value ^ word_tc}} ^ bit_tc;

  // Build the channel operation
  always_comb begin
    op_nxt.kind = i_op.kind;
    op_nxt.bank = i_op.bank;
    op_nxt.row = i_op.row;
    op_nxt.col = i_op.col;
    op_nxt.compare = i_op.compare;
    op_nxt.reread_ok = i_op.reread_ok;
    op_nxt.pair_first = i_op.pair_first;
    op_nxt.pattern = i_op.pattern;
    op_nxt.pc = i_op.pc;
    unique case (i_op.kind)
      OPK_READ, OPK_WRITE: op_nxt.data = pattern_data;
      OPK_PAUSE: op_nxt.data = CW_W'(i_op.pause_m1);
      default: op_nxt.data = '0;
    endcase
  end

  // Output register, not ready while in reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_r <= 1'b0;
    end else begin
      running_r <= 1'b1;
    end
  end

  assign o_op_ready = running_r && (!valid_r || i_op_ready);
  assign take = i_op_valid && o_op_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_r <= 1'b0;
    end else if (i_flush) begin
      valid_r <= 1'b0;
    end else if (o_op_ready) begin
      valid_r <= i_op_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      op_r <= op_nxt;
    end
  end

  assign o_op_valid = valid_r;
  assign o_op = op_r;

`ifndef SYNTHESIS
  // Output holds while stalled
  assert property (@(posedge clk) disable iff (!rst_n)
      o_op_valid && !i_op_ready && !i_flush |=> o_op_valid && $stable(
      o_op
  ));

  // No output in the cycle after a flush
  assert property (@(posedge clk) disable iff (!rst_n) i_flush |=> !o_op_valid);
`endif

endmodule
