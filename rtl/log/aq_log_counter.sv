// Split-carry event counter

module aq_log_counter #(
    parameter int unsigned INC_W = 1,
    parameter bit COUNT_AT_CLEAR = 1'b0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             i_clear,
    input  logic [INC_W-1:0] i_inc,
    input  logic             i_snap,
    output logic [     31:0] o_lo,
    output logic [     31:0] o_hi_snap
);

  localparam int unsigned HALF_W = 32;

  logic [HALF_W-1:0] lo_r;
  logic [HALF_W-1:0] hi_r;
  logic carry_r;
  logic [HALF_W-1:0] snap_r;
  logic [HALF_W-1:0] hi_sum;
  logic [HALF_W:0] lo_sum;

  assign lo_sum = {1'b0, lo_r} + (HALF_W + 1)'(i_inc);
  assign hi_sum = hi_r + HALF_W'(carry_r);

  // Carry into the high half one cycle late. With COUNT_AT_CLEAR the clear loads the increment of
  // its cycle, because an event in flight at a start belongs to the new test.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lo_r <= '0;
      hi_r <= '0;
      carry_r <= 1'b0;
      snap_r <= '0;
    end else if (i_clear) begin
      lo_r <= COUNT_AT_CLEAR ? HALF_W'(i_inc) : '0;
      hi_r <= '0;
      carry_r <= 1'b0;
      snap_r <= '0;
    end else begin
      lo_r <= lo_sum[HALF_W-1:0];
      carry_r <= lo_sum[HALF_W];
      hi_r <= hi_sum;
      if (i_snap) begin
        snap_r <= hi_sum;
      end
    end
  end

  assign o_lo = lo_r;
  assign o_hi_snap = snap_r;

`ifndef SYNTHESIS
  logic [2*HALF_W:0] total;
  logic [2*HALF_W:0] cleared;

  assign total   = {1'b0, hi_r, lo_r} + {HALF_W'(carry_r), HALF_W'(0)};
  assign cleared = COUNT_AT_CLEAR ? (2 * HALF_W + 1)'(i_inc) : '0;

  a_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear) ##1 (total == $past(
      total
  ) + (2 * HALF_W + 1)'($past(
      i_inc
  ))));
  a_clear_count :
  assert property (@(posedge clk) disable iff (!rst_n) i_clear |=> (total == $past(cleared)));
  a_carry_settles :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   carry_r |-> (lo_r < HALF_W'(1 << INC_W)));
`endif

endmodule
