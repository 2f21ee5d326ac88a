// Row lane decision

module aq_sched_row
  import aq_pkg::*;
  import aq_sched_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   i_issue_ok,
    input  logic                   i_stopped,
    input  logic                   i_abort,
    input  maint_e                 i_maint,
    input  logic                   i_close_prea,
    input  logic                   i_lanes_idle,
    input  logic                   i_reread_valid,
    input  logic      [BANK_W-1:0] i_reread_bank,
    input  logic      [ ROW_W-1:0] i_reread_row,
    input  logic                   i_reread_hit,
    input  logic                   i_scan_valid,
    input  logic      [BANK_W-1:0] i_scan_bank,
    input  logic      [ ROW_W-1:0] i_scan_row,
    input  logic      [ BANKS-1:0] i_bank_open,
    input  logic      [ BANKS-1:0] i_bank_pre_ok_next,
    input  logic      [ BANKS-1:0] i_bank_act_ok_next,
    input  logic                   i_all_pre_ok_next,
    input  logic                   i_all_act_ok_next,
    input  logic                   i_rfc_ok_next,
    input  logic                   i_gap_ok,
    input  logic                   i_pair_open,
    input  logic                   i_col_pick_valid,
    input  logic                   i_col_pick_pair,
    input  logic      [BANK_W-1:0] i_col_pick_bank,
    input  logic                   i_col_out_valid,
    input  logic                   i_col_out_paired,
    input  logic      [BANK_W-1:0] i_col_out_bank,
    input  logic                   i_row_out_valid,
    input  logic      [BANK_W-1:0] i_row_out_bank,
    input  logic                   i_row_out_maint,
    output logic                   o_pick_valid,
    output row_slot_t              o_pick
);

  logic target_valid;
  logic [BANK_W-1:0] target_bank;
  logic [ROW_W-1:0] target_row;
  logic bank_ok;
  logic clear;
  logic maint_prea;
  logic maint_ref;

  // A pending re-read takes the row lane before the window
  always_comb begin
    if (i_reread_valid) begin
      target_valid = !i_reread_hit;
      target_bank  = i_reread_bank;
      target_row   = i_reread_row;
    end else begin
      target_valid = i_scan_valid && !i_abort;
      target_bank  = i_scan_bank;
      target_row   = i_scan_row;
    end
  end

  assign bank_ok = i_bank_open[target_bank] ? i_bank_pre_ok_next[target_bank] :
                                              i_bank_act_ok_next[target_bank];

  // Keep clear of every pair, of the banks that either lane holds or is about
  // to load, and of a PREA or REF still presented
  assign clear = !i_pair_open && !(i_col_out_valid && i_col_out_paired) &&
                 !(i_col_pick_valid && i_col_pick_pair) &&
                 !(i_col_pick_valid && (i_col_pick_bank == target_bank)) &&
                 !(i_col_out_valid && (i_col_out_bank == target_bank)) &&
                 !i_row_out_maint && !(i_row_out_valid && (i_row_out_bank == target_bank));

  assign maint_prea = ((i_maint == MAINT_REF_PREA) || (i_maint == MAINT_START_PREA) ||
                       ((i_maint == MAINT_PAUSE_PREA) && !i_abort)) &&
                      !i_stopped && i_lanes_idle && i_all_pre_ok_next && i_rfc_ok_next && i_gap_ok;
  assign maint_ref = (i_maint == MAINT_REF) && !i_stopped && i_lanes_idle && i_all_act_ok_next &&
                     i_rfc_ok_next && i_gap_ok;

  // Pick a PREA, a REF or the target's PRE or ACT
  always_comb begin
    o_pick_valid = 1'b0;
    o_pick.cmd   = i_bank_open[target_bank] ? ROW_PRE : ROW_ACT;
    o_pick.bank  = target_bank;
    o_pick.addr  = target_row;
    if (maint_prea || i_close_prea) begin
      o_pick_valid = 1'b1;
      o_pick.cmd   = ROW_PREA;
    end else if (maint_ref) begin
      o_pick_valid = 1'b1;
      o_pick.cmd   = ROW_REF;
    end else begin
      o_pick_valid = i_issue_ok && target_valid && i_rfc_ok_next && i_gap_ok && bank_ok && clear;
    end
  end

`ifndef SYNTHESIS
  a_maint_alone :
  assert property (@(posedge clk) disable iff (!rst_n) (maint_prea || maint_ref) |-> i_lanes_idle);
  a_ref_after_prea :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (o_pick_valid && (o_pick.cmd == ROW_REF)) |-> (i_bank_open == '0));
  a_pick_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (o_pick_valid && ((o_pick.cmd == ROW_ACT) || (o_pick.cmd == ROW_PRE))) |->
                   !(i_row_out_valid && (i_row_out_bank == o_pick.bank)));
`endif

endmodule
