// Comparator read credit and discarded reads

module aq_cmp_credit
  import aq_pkg::*;
  import aq_cmp_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     i_start,
    input  logic                     i_rd_issue_valid,
    input  logic                     i_rd_issue_reread,
    input  logic                     i_stop,
    input  logic [OUTSTANDING_W-1:0] i_queue_level,
    input  logic                     i_accept,
    input  logic                     i_accept_original,
    input  logic                     i_end,
    input  logic [  ANA_LEVEL_W-1:0] i_ana_level,
    input  logic                     i_fail_valid,
    input  logic                     i_reread_valid,
    input  logic [OUTSTANDING_W-1:0] i_class_level,
    output logic                     o_rd_room,
    output logic [    DISCARD_W-1:0] o_discard
);

  localparam int unsigned CREDIT_MARGIN = 2;

  logic q_push;
  logic issue_original;
  logic [CREDIT_W-1:0] q_level_nxt;
  logic [CREDIT_W-1:0] reserved_r;
  logic [CREDIT_W-1:0] reserved_nxt;
  logic [CREDIT_W-1:0] analyzer_need;
  logic queue_ok_r;
  logic analyzer_ok_r;

  // Discarded reads
  logic [CREDIT_W-1:0] originals_r;
  logic stop_seen_r;
  logic late_original;
  logic [DISCARD_W-1:0] discard_nxt;
  logic [DISCARD_W-1:0] discard_r;

  assign q_push = i_rd_issue_valid && !i_stop;
  assign issue_original = q_push && !i_rd_issue_reread;

  // Credit for the next cycle
  always_comb begin
    q_level_nxt = CREDIT_W'(i_queue_level) + CREDIT_W'(q_push) - CREDIT_W'(i_accept);
    reserved_nxt = reserved_r + CREDIT_W'(issue_original) - CREDIT_W'(i_end);
    analyzer_need = reserved_nxt + CREDIT_W'(i_ana_level) + CREDIT_W'(i_fail_valid)
        + CREDIT_W'(CREDIT_MARGIN);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved_r <= '0;
      queue_ok_r <= 1'b0;
      analyzer_ok_r <= 1'b0;
    end else if (i_start) begin
      reserved_r <= '0;
      queue_ok_r <= 1'b1;
      analyzer_ok_r <= 1'b1;
    end else begin
      reserved_r <= reserved_nxt;
      queue_ok_r <= (q_level_nxt + CREDIT_W'(CREDIT_MARGIN) <= CREDIT_W'(OUTSTANDING));
      analyzer_ok_r <= (analyzer_need <= CREDIT_W'(ANA_FIFO_DEPTH));
    end
  end

  // A waiting re-read request bypasses the analyzer term, because the scheduler
  // issues it ahead of new reads and it adds no record.
  assign o_rd_room = !i_stop && queue_ok_r && (analyzer_ok_r || i_reread_valid);

  // Count the original reads still in the queue
  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      originals_r <= '0;
    end else begin
      originals_r <= originals_r + CREDIT_W'(issue_original) - CREDIT_W'(i_accept_original);
    end
  end

  // Count what the error leaves without a result. By the first stop cycle the last accepted
  // return has reached the class FIFO, and later RDs are no longer queued.
  assign late_original = i_rd_issue_valid && i_stop && !i_rd_issue_reread;

  always_comb begin
    discard_nxt = DISCARD_W'(late_original);
    if (i_stop && !stop_seen_r) begin
      discard_nxt = discard_nxt + DISCARD_W'(originals_r) + DISCARD_W'(i_class_level);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      stop_seen_r <= 1'b0;
      discard_r   <= '0;
    end else begin
      stop_seen_r <= i_stop;
      discard_r   <= discard_nxt;
    end
  end

  assign o_discard = discard_r;

`ifndef SYNTHESIS
  a_reserved_bound :
  assert property (@(posedge clk) disable iff (!rst_n) reserved_r <= CREDIT_W'(OUTSTANDING));
  a_originals_queued :
  assert property (@(posedge clk) disable iff (!rst_n) originals_r <= CREDIT_W'(i_queue_level));
  a_discard_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n) (discard_r != '0) |-> i_stop);
  a_discard_within_reservations :
  assert property (@(posedge clk) disable iff (!rst_n || i_start)
                   (i_stop && !stop_seen_r) |-> ((originals_r + CREDIT_W'(i_class_level)) <= reserved_r));
`endif

endmodule
