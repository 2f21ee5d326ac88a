// Data generator with operation FIFO

module aq_dgen_fifo
  import aq_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  cfg_t                     i_cfg,
    input  logic                     i_flush,
    input  logic                     i_op_valid,
    output logic                     o_op_ready,
    input  gen_op_t                  i_op,
    output logic                     o_op_valid,
    input  logic                     i_op_ready,
    output chan_op_t                 o_op,
    output logic                     o_push,
    output logic     [OP_FIFO_W-1:0] o_level
);

  logic dgen_op_valid;
  logic fifo_in_ready;
  chan_op_t dgen_op;

  // Connect both as aq_chan does
  aq_dgen u_dgen (
      .clk(clk),
      .rst_n(rst_n),
      .i_cfg(i_cfg),
      .i_flush(i_flush),
      .i_op_valid(i_op_valid),
      .o_op_ready(o_op_ready),
      .i_op(i_op),
      .o_op_valid(dgen_op_valid),
      .i_op_ready(fifo_in_ready),
      .o_op(dgen_op)
  );

  aq_cmp_fifo #(
      .WIDTH  ($bits(chan_op_t)),
      .DEPTH  (OP_FIFO_DEPTH),
      .MACRO  ("fakeregfile_64x64"),
      .LEVEL_W(OP_FIFO_W)
  ) u_op_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .i_flush(i_flush),
      .i_valid(dgen_op_valid),
      .o_ready(fifo_in_ready),
      .i_data(dgen_op),
      .o_valid(o_op_valid),
      .i_ready(i_op_ready),
      .o_data(o_op),
      .o_level(o_level)
  );

  assign o_push = dgen_op_valid && fifo_in_ready;

endmodule
