// Bank state and timers

module aq_sched_bank
  import aq_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [T_SHORT_W-1:0] i_t_rcd,
    input  logic [T_SHORT_W-1:0] i_t_ras,
    input  logic [T_SHORT_W-1:0] i_t_rp,
    input  logic [T_SHORT_W-1:0] i_t_wr,
    input  logic                 i_act,
    input  logic                 i_pre,
    input  logic                 i_wr,
    input  logic [    ROW_W-1:0] i_row,
    output logic                 o_open,
    output logic [    ROW_W-1:0] o_row,
    output logic                 o_col_ok_next,
    output logic                 o_pre_ok_next,
    output logic                 o_act_ok_next
);

  logic                 open_r;
  logic [    ROW_W-1:0] row_r;
  logic [T_SHORT_W-1:0] rcd_r;
  logic [T_SHORT_W-1:0] ras_r;
  logic [T_SHORT_W-1:0] rp_r;
  logic [T_SHORT_W-1:0] wr_r;
  logic                 col_ok;
  logic                 pre_ok;
  logic                 act_ok;

  // A timer loaded with T at a handshake reads 0 from T cycles later on
  function automatic logic [T_SHORT_W-1:0] start_value(input logic [T_SHORT_W-1:0] t);
    return (t == '0) ? '0 : t - 1'b1;
  endfunction

  function automatic logic [T_SHORT_W-1:0] step(input logic [T_SHORT_W-1:0] count);
    return (count == '0) ? '0 : count - 1'b1;
  endfunction

  // Track the open row
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_r <= 1'b0;
    end else if (i_act) begin
      open_r <= 1'b1;
    end else if (i_pre) begin
      open_r <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (i_act) begin
      row_r <= i_row;
    end
  end

  // Count the bank timers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rcd_r <= '0;
      ras_r <= '0;
      rp_r  <= '0;
      wr_r  <= '0;
    end else begin
      rcd_r <= i_act ? start_value(i_t_rcd) : step(rcd_r);
      ras_r <= i_act ? start_value(i_t_ras) : step(ras_r);
      rp_r  <= i_pre ? start_value(i_t_rp) : step(rp_r);
      wr_r  <= i_wr ? start_value(i_t_wr) : step(wr_r);
    end
  end

  assign col_ok        = (rcd_r == '0);
  assign pre_ok        = (ras_r == '0) && (wr_r == '0);
  assign act_ok        = (rp_r == '0);
  assign o_open        = open_r;
  assign o_row         = row_r;

  // A command decided now reaches the port in the next cycle at the earliest
  assign o_col_ok_next = (rcd_r <= T_SHORT_W'(1));
  assign o_pre_ok_next = (ras_r <= T_SHORT_W'(1)) && (wr_r <= T_SHORT_W'(1));
  assign o_act_ok_next = (rp_r <= T_SHORT_W'(1));

`ifndef SYNTHESIS
  a_act_closed :
  assert property (@(posedge clk) disable iff (!rst_n) i_act |-> !open_r && act_ok);
  a_pre_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) i_pre |-> pre_ok);
  a_wr_open :
  assert property (@(posedge clk) disable iff (!rst_n) i_wr |-> open_r && col_ok);
  a_act_pre_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(i_act && i_pre));
`endif

endmodule
