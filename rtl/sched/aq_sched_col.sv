// Column lane decision

module aq_sched_col
  import aq_pkg::*;
  import aq_sched_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     i_issue_ok,
    input  logic                     i_stopped,
    input  logic                     i_abort,
    input  logic                     i_pair_open,
    input  chan_op_t                 i_head,
    /* verilator lint_off UNUSEDSIGNAL */  // the partner's data is taken from the head a cycle later
    input  chan_op_t                 i_partner,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     i_head_valid,
    input  logic                     i_partner_valid,
    input  logic                     i_head_hit,
    input  logic                     i_partner_hit,
    input  logic                     i_head_held,
    input  logic                     i_partner_held,
    input  logic                     i_hold_enable,
    input  logic                     i_bypass,
    input  logic        [ BANKS-1:0] i_bank_col_ok_next,
    input  logic                     i_rfc_ok_next,
    input  logic                     i_gap_ok,
    input  logic                     i_rd_room,
    input  logic                     i_reread_valid,
    input  reread_req_t              i_reread,
    input  logic                     i_reread_hit,
    input  logic                     i_row_out_valid,
    input  logic        [BANK_W-1:0] i_row_out_bank,
    input  logic                     i_row_out_maint,
    input  logic                     i_col_out_valid,
    input  logic                     i_col_out_rd,
    input  logic                     i_col_out_reread,
    input  logic        [ TAG_W-1:0] i_tag,
    output logic                     o_pick_valid,
    output col_slot_t                o_pick,
    output col_src_e                 o_src
);

  logic head_is_pair;
  logic head_single_ok;
  logic partner_ok;
  logic pair_ok;
  logic head_ok;
  logic reread_ok;
  logic row_blocks_head;
  logic row_blocks_reread;

  // A pending PREA or REF, or a pending row command to the same bank, blocks the column lane
  assign row_blocks_head = i_row_out_maint || (i_row_out_valid && (i_row_out_bank == i_head.bank));
  assign row_blocks_reread = i_row_out_maint ||
                             (i_row_out_valid && (i_row_out_bank == i_reread.bank));

  // A pair whose partner is a pause or the end marker goes out alone
  assign head_is_pair = i_head.pair_first && i_partner_valid && is_access(i_partner.kind);

  assign head_single_ok = i_head_valid && is_access(
      i_head.kind
  ) && i_head_hit && i_bank_col_ok_next[i_head.bank] && i_rfc_ok_next && i_gap_ok &&
      !row_blocks_head && ((i_head.kind == OPK_READ) ? i_rd_room : !(i_hold_enable && i_head_held));

  assign partner_ok = i_partner_hit && i_bank_col_ok_next[i_partner.bank] &&
                      ((i_partner.kind == OPK_READ) ? i_rd_room :
                                                      !(i_hold_enable && i_partner_held));

  // A RD pair needs two result entries beyond a RD that is still presented,
  // and i_rd_room promises only two, so such a pair waits for the lane.
  assign pair_ok = partner_ok && !i_row_out_valid &&
                   !((i_head.kind == OPK_READ) && (i_partner.kind == OPK_READ) &&
                     i_col_out_valid && i_col_out_rd);

  assign head_ok = head_single_ok &&
                   (head_is_pair ? pair_ok : (!i_head.pair_first || i_partner_valid));

  // The comparator keeps a re-read request until its RD handshake, so a
  // request whose RD waits in the lane is not taken a second time.
  assign reread_ok = i_reread_hit && i_bank_col_ok_next[i_reread.bank] && i_rfc_ok_next &&
                     i_gap_ok && i_rd_room && !row_blocks_reread &&
                     !(i_col_out_valid && i_col_out_reread);

  // Pick the partner, a re-read or the head
  always_comb begin
    o_pick_valid   = 1'b0;
    o_src          = SRC_HEAD;
    o_pick.pair    = 1'b0;
    o_pick.partner = 1'b0;
    if (i_pair_open) begin
      o_pick_valid   = !i_stopped && i_head_valid;
      o_pick.partner = 1'b1;
    end else if (i_issue_ok && i_reread_valid) begin
      o_pick_valid = reread_ok;
      o_src        = SRC_REREAD;
    end else if (i_issue_ok && !i_abort) begin
      o_pick_valid = head_ok;
      o_pick.pair  = head_is_pair;
    end
  end

  // Fill the command from the head or the re-read request
  always_comb begin
    o_pick.bypass    = i_bypass;
    o_pick.issue     = '0;
    o_pick.issue.tag = i_tag;
    if (o_src == SRC_REREAD) begin
      o_pick.cmd             = COL_RD;
      o_pick.issue.bank      = i_reread.bank;
      o_pick.issue.row       = i_reread.row;
      o_pick.issue.col       = i_reread.col;
      o_pick.issue.expected  = i_reread.expected;
      o_pick.issue.compare   = 1'b1;
      o_pick.issue.reread_ok = 1'b0;
      o_pick.issue.reread    = 1'b1;
      o_pick.issue.pattern   = i_reread.pattern;
      o_pick.issue.pc        = i_reread.pc;
    end else begin
      o_pick.cmd             = (i_head.kind == OPK_WRITE) ? COL_WR : COL_RD;
      o_pick.issue.bank      = i_head.bank;
      o_pick.issue.row       = i_head.row;
      o_pick.issue.col       = i_head.col;
      o_pick.issue.expected  = i_head.data;
      o_pick.issue.compare   = i_head.compare;
      o_pick.issue.reread_ok = i_head.reread_ok;
      o_pick.issue.reread    = 1'b0;
      o_pick.issue.pattern   = i_head.pattern;
      o_pick.issue.pc        = i_head.pc;
    end
  end

`ifndef SYNTHESIS
  a_pair_first_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(o_pick.pair && o_pick.partner));
  a_reread_never_pairs :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (o_src == SRC_REREAD) |-> !o_pick.pair && !o_pick.partner);
  a_reread_hits :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (o_pick_valid && (o_src == SRC_REREAD)) |-> i_reread_hit && i_rd_room);
`endif

endmodule
