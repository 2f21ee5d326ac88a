// Logger FIFO with drop flag

module aq_log_fifo #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 64,
    parameter string MACRO = "fakeregfile_64x64",
    parameter int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               i_clear,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_data,
    input  logic               i_pop,
    output logic               o_valid,
    output logic [  WIDTH-1:0] o_head,
    output logic [LEVEL_W-1:0] o_level,
    output logic               o_ready,
    output logic               o_dropped,
    output logic               o_overflow
);

  logic overflow_r;

  // A pop does not make room for an entry that arrives in the same cycle, so
  // that entry is dropped when the FIFO was full at the start of the cycle.
  assign o_dropped  = i_push && !o_ready;
  assign o_overflow = overflow_r;

  aq_cmp_fifo #(
      .WIDTH  (WIDTH),
      .DEPTH  (DEPTH),
      .MACRO  (MACRO),
      .LEVEL_W(LEVEL_W)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .i_flush(i_clear),
      .i_valid(i_push),
      .o_ready(o_ready),
      .i_data(i_data),
      .o_valid(o_valid),
      .i_ready(i_pop),
      .o_data(o_head),
      .o_level(o_level)
  );

  // Flag a drop until the next clear
  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      overflow_r <= 1'b0;
    end else if (o_dropped) begin
      overflow_r <= 1'b1;
    end
  end

`ifndef SYNTHESIS
  logic pushed;
  logic popped;
  logic [LEVEL_W:0] level_next;

  assign pushed = i_push && o_ready;
  assign popped = i_pop && o_valid;
  assign level_next = {1'b0, o_level} + (LEVEL_W + 1)'(pushed) - (LEVEL_W + 1)'(popped);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) o_level <= LEVEL_W'(DEPTH));
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) popped |-> (o_level != '0));
  a_valid_level :
  assert property (@(posedge clk) disable iff (!rst_n) o_valid == (o_level != '0));
  a_level_step :
  assert property (@(posedge clk) disable iff (!rst_n) !i_clear |=> ({1'b0, o_level} == $past(
      level_next
  )));
  a_level_clear :
  assert property (@(posedge clk) disable iff (!rst_n) i_clear |=> (o_level == '0) && !o_overflow);
  a_drop_only_full :
  assert property (@(posedge clk) disable iff (!rst_n) o_dropped |-> (o_level == LEVEL_W'(DEPTH)));
  a_drop_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) (o_dropped && !i_clear) |=> o_overflow);
`endif

endmodule
