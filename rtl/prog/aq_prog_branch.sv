// Pending branch table

module aq_prog_branch
  import aq_pkg::*;
#(
    parameter int unsigned BRANCHES = 8,
    parameter int unsigned BODY_W   = PC_W + 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              i_clear,
    input  logic              i_retire,
    input  logic [  PC_W-1:0] i_word_pc,
    input  logic              i_in_ext,
    input  logic [BODY_W-1:0] i_body,
    input  logic              i_add,
    input  logic [  PC_W-1:0] i_target,
    output logic              o_landing_bad,
    output logic              o_open_here,
    output logic              o_full,
    output logic              o_pending
);

  logic [BRANCHES-1:0] valid_r;
  logic [BRANCHES-1:0] valid_nxt;
  logic [BRANCHES-1:0][PC_W-1:0] target_r;
  logic [BRANCHES-1:0][PC_W-1:0] target_nxt;
  logic [BRANCHES-1:0][BODY_W-1:0] body_r;
  logic [BRANCHES-1:0][BODY_W-1:0] body_nxt;
  logic [BRANCHES-1:0] hit;
  logic [BRANCHES-1:0] left;
  logic [BRANCHES-1:0] free;
  logic [BRANCHES-1:0] slot;

  // Match pending branches against this word
  always_comb begin
    o_landing_bad = 1'b0;
    o_open_here   = 1'b0;
    for (int i = 0; i < BRANCHES; i++) begin
      hit[i] = valid_r[i] && (target_r[i] == i_word_pc);
      if (hit[i] && (i_in_ext || (body_r[i] != i_body))) begin
        o_landing_bad = 1'b1;
      end
      left[i] = valid_r[i] && !hit[i];
      if (left[i] && (body_r[i] == i_body)) begin
        o_open_here = 1'b1;
      end
    end
    free = ~left;
    slot = free & (~free + 1'b1);
  end

  // Retire the branches that land here and take a new one in the lowest free slot
  always_comb begin
    valid_nxt  = valid_r;
    target_nxt = target_r;
    body_nxt   = body_r;
    if (i_clear) begin
      valid_nxt = '0;
    end
    if (i_retire) begin
      valid_nxt = left;
    end
    if (i_add) begin
      for (int i = 0; i < BRANCHES; i++) begin
        if (slot[i]) begin
          valid_nxt[i]  = 1'b1;
          target_nxt[i] = i_target;
          body_nxt[i]   = i_body;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_r  <= '0;
      target_r <= '0;
      body_r   <= '0;
    end else begin
      valid_r  <= valid_nxt;
      target_r <= target_nxt;
      body_r   <= body_nxt;
    end
  end

  assign o_full = (free == '0);
  assign o_pending = (left != '0);

`ifndef SYNTHESIS
  a_add_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) i_add |-> !o_full && $onehot(slot));
  a_add_on_scan :
  assert property (@(posedge clk) disable iff (!rst_n) i_add |-> i_retire);
  a_clear_alone :
  assert property (@(posedge clk) disable iff (!rst_n) i_clear |-> !i_retire && !i_add);
`endif

endmodule
