// Scheduler look-ahead window

module aq_sched_window
  import aq_pkg::*;
  import aq_sched_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   i_clear,
    input  logic                                   i_flush,
    input  logic                                   i_push,
    input  chan_op_t                               i_op,
    input  logic     [HOLD_INDEX_W-1:0]            i_push_index,
    input  logic                                   i_pop,
    input  logic     [       BANKS-1:0]            i_bank_open,
    input  logic     [       BANKS-1:0][ROW_W-1:0] i_bank_row,
    output logic                                   o_full,
    output entry_t                                 o_head,
    output entry_t                                 o_partner,
    output logic                                   o_head_valid,
    output logic                                   o_partner_valid,
    output logic                                   o_head_hit,
    output logic                                   o_partner_hit,
    output logic                                   o_scan_valid,
    output logic     [      BANK_W-1:0]            o_scan_bank,
    output logic     [       ROW_W-1:0]            o_scan_row
);

  entry_t [WINDOW-1:0] win_r;
  logic [WIN_CNT_W-1:0] count_r;
  logic [WINDOW-1:0] entry_live;
  logic [WINDOW-1:0] entry_hit;
  logic [WINDOW-1:0] entry_same_bank_before;
  logic scan_found;
  logic [WIN_IDX_W-1:0] scan_index;

  assign o_full = (count_r == WIN_CNT_W'(WINDOW));
  assign o_head = win_r[0];
  assign o_partner = win_r[1];
  assign o_head_valid = (count_r != '0);
  assign o_partner_valid = (count_r > WIN_CNT_W'(1));
  assign o_head_hit = entry_hit[0];
  assign o_partner_hit = entry_hit[1];

  // Shift on pop, append at the tail
  always_ff @(posedge clk) begin
    if (i_pop) begin
      for (int i = 0; i < WINDOW - 1; i++) begin
        win_r[i] <= win_r[i+1];
      end
    end
    if (i_push) begin
      win_r[WIN_IDX_W'(count_r-WIN_CNT_W'(i_pop))].op <= i_op;
      win_r[WIN_IDX_W'(count_r-WIN_CNT_W'(i_pop))].hold_index <= i_push_index;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || i_clear || i_flush) begin
      count_r <= '0;
    end else begin
      count_r <= count_r - WIN_CNT_W'(i_pop) + WIN_CNT_W'(i_push);
    end
  end

  // Row hits of the window entries
  always_comb begin
    for (int i = 0; i < WINDOW; i++) begin
      entry_live[i] = (WIN_CNT_W'(i) < count_r) && is_access(win_r[i].op.kind);
      entry_hit[i] = i_bank_open[win_r[i].op.bank] &&
                     (i_bank_row[win_r[i].op.bank] == win_r[i].op.row);
      entry_same_bank_before[i] = 1'b0;
      for (int j = 0; j < i; j++) begin
        if (win_r[j].op.bank == win_r[i].op.bank) begin
          entry_same_bank_before[i] = 1'b1;
        end
      end
    end
  end

  // Find the first entry whose row is not open, stopping at a pause or end
  always_comb begin
    logic stop_scan;
    scan_found = 1'b0;
    scan_index = '0;
    stop_scan  = 1'b0;
    for (int i = 0; i < WINDOW; i++) begin
      if (!stop_scan) begin
        if (!entry_live[i]) begin
          stop_scan = 1'b1;
        end else if (!entry_hit[i]) begin
          scan_found = 1'b1;
          scan_index = WIN_IDX_W'(i);
          stop_scan  = 1'b1;
        end
      end
    end
  end

  // An earlier entry of the same bank keeps the row lane off that bank
  assign o_scan_valid = scan_found && !entry_same_bank_before[scan_index];
  assign o_scan_bank  = win_r[scan_index].op.bank;
  assign o_scan_row   = win_r[scan_index].op.row;

`ifndef SYNTHESIS
  a_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) count_r <= WIN_CNT_W'(WINDOW));
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear || i_flush)
                   (i_push && !i_pop) |-> !o_full);
  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear || i_flush)
                   i_pop |-> o_head_valid);
`endif

endmodule
