// Comparator return check

module aq_cmp_head
  import aq_pkg::*;
  import aq_cmp_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the read fields are used
    input  cfg_t                           i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           i_start,
    input  logic                           i_rd_issue_valid,
    input  rd_issue_t                      i_rd_issue,
    // Registered return
    input  logic                           i_ret_valid,
    input  logic       [       DATA_W-1:0] i_ret_data,
    input  logic       [        ECC_K-1:0] i_ret_check,
    input  sev_e                           i_ret_severity,
    input  logic       [        PAR_W-1:0] i_ret_par,
    input  logic                           i_ret_cpar,
    input  logic       [        TAG_W-1:0] i_ret_tag,
    input  logic       [        GEN_W-1:0] i_ret_gen,
    // Queue
    output logic       [OUTSTANDING_W-1:0] o_level,
    output logic                           o_accept,
    output logic                           o_accept_original,
    // Compare stage
    output logic                           o_valid,
    output logic                           o_spurious,
    output logic                           o_late,
    output cmp_stage_t                     o_entry,
    output logic       [         CW_W-1:0] o_mask,
    output logic                           o_fail,
    output logic                           o_parity_err,
    output logic       [        POP_W-1:0] o_popcount,
    output logic       [        ECC_K-1:0] o_check,
    output sev_e                           o_severity,
    // First error
    output logic                           o_stop,
    output ch_err_e                        o_err
);

  // Register-file part of a queue entry
  typedef struct packed {
    word_addr_t           addr;
    logic [DATA_W-1:0]    expected;
    logic                 compare;
    logic                 reread_ok;
    logic                 reread;
    logic [PAT_IDX_W-1:0] pattern;
    logic [PC_W-1:0]      pc;
    logic [TIME_W-1:0]    issued;
  } entry_t;

  // Expected check bits on top, held in the flop array of the queue
  typedef struct packed {
    logic [ECC_K-1:0] check;
    entry_t           entry;
  } slot_t;

  // Cycle stamps
  logic [TIME_W-1:0] now_r;
  logic [TIME_W-1:0] port_time_r;

  // Queue
  slot_t issue_slot;
  slot_t head_slot;
  entry_t head;
  logic [CW_W-1:0] head_expected;
  logic q_push;
  logic q_pop;
  logic q_ready;
  logic q_valid;
  logic [TAG_W-1:0] head_tag_r;
  logic [GEN_W-1:0] tag_gen_r;

  // First stage decisions
  logic [TIME_W-1:0] age;
  logic outstanding;
  logic stale;
  logic timeout;
  logic tag_err;
  logic accept;
  logic spurious;

  // Second stage and error
  logic s2_valid_r;
  logic s2_spurious_r;
  logic s2_late_r;
  cmp_stage_t s2_entry_r;
  logic stop_r;
  logic stop_nxt;
  ch_err_e err_r;

  // Stamp every cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_r <= '0;
      port_time_r <= '0;
    end else begin
      now_r <= now_r + 1'b1;
      port_time_r <= now_r;
    end
  end

  // Queue the issued reads
  always_comb begin
    issue_slot.check = i_rd_issue.expected[CW_W-1:DATA_W];
    issue_slot.entry.addr.bank = i_rd_issue.bank;
    issue_slot.entry.addr.row = i_rd_issue.row;
    issue_slot.entry.addr.col = i_rd_issue.col;
    issue_slot.entry.expected = i_rd_issue.expected[DATA_W-1:0];
    issue_slot.entry.compare = i_rd_issue.compare;
    issue_slot.entry.reread_ok = i_rd_issue.reread_ok;
    issue_slot.entry.reread = i_rd_issue.reread;
    issue_slot.entry.pattern = i_rd_issue.pattern;
    issue_slot.entry.pc = i_rd_issue.pc;
    issue_slot.entry.issued = now_r;
  end

  assign q_push = i_rd_issue_valid && !stop_r;

  aq_cmp_fifo #(
      .WIDTH  ($bits(slot_t)),
      .DEPTH  (OUTSTANDING),
      .MACRO  ("fakeregfile_128x64"),
      .LEVEL_W(OUTSTANDING_W),
      .FLOP_W (ECC_K)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .i_flush(i_start),
      .i_valid(q_push),
      .o_ready(q_ready),
      .i_data(issue_slot),
      .o_valid(q_valid),
      .i_ready(q_pop),
      .o_data(head_slot),
      .o_level(o_level)
  );

  assign head = head_slot.entry;
  assign head_expected = {head_slot.check, head.expected};

  // Count the head's tag instead of storing it, which keeps a queue entry
  // within two macros. Tags are issue numbers modulo 128 from the start.
  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      head_tag_r <= '0;
    end else if (q_pop) begin
      head_tag_r <= head_tag_r + 1'b1;
    end
  end

  // Count the starts like the channel engine does for the scheduler
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_gen_r <= '0;
    end else if (i_start) begin
      tag_gen_r <= tag_gen_r + 1'b1;
    end
  end

  // Drop a return of an earlier test before anything else. It only counts as spurious.
  assign stale = i_ret_valid && (i_ret_gen != tag_gen_r);

  // Check the return against the head. A head pushed in the return's own
  // cycle has age 0 and is not outstanding yet.
  assign age = port_time_r - head.issued;
  assign outstanding = q_valid && (age != '0);
  assign timeout = !stop_r && outstanding && (age > TIME_W'(i_cfg.rd_timeout));
  assign tag_err = !stop_r && !timeout && i_ret_valid && !stale && outstanding &&
      (i_ret_tag != head_tag_r);
  assign accept = !stop_r && !timeout && i_ret_valid && !stale && outstanding &&
      (i_ret_tag == head_tag_r);
  assign spurious = i_ret_valid && !accept && !tag_err;
  assign q_pop = accept;
  assign stop_nxt = stop_r || timeout || tag_err;

  assign o_accept = accept;
  assign o_accept_original = accept && !head.reread;

  aq_cmp_diff u_diff (
      .clk(clk),
      .i_load(accept),
      .i_ecc_on(i_cfg.ecc_on),
      .i_data(i_ret_data),
      .i_check(i_ret_check),
      .i_severity(i_ret_severity),
      .i_expected(head_expected),
      .i_par(i_ret_par),
      .i_cpar(i_ret_cpar),
      .o_mask(o_mask),
      .o_fail(o_fail),
      .o_parity_err(o_parity_err),
      .o_popcount(o_popcount),
      .o_check(o_check),
      .o_severity(o_severity)
  );

  // Second stage registers
  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= accept;
    end
  end

  // Keep a spurious return across a start for the new test to count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_spurious_r <= 1'b0;
    end else begin
      s2_spurious_r <= spurious;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      s2_entry_r <= '{
          addr: head.addr,
          expected: head_expected,
          compare: head.compare,
          reread_ok: head.reread_ok,
          reread: head.reread,
          pattern: head.pattern,
          pc: head.pc
      };
      s2_late_r <= (age > TIME_W'(i_cfg.rd_latency));
    end
  end

  // Latch the first error
  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      stop_r <= 1'b0;
      err_r  <= CERR_NONE;
    end else if (!stop_r) begin
      stop_r <= stop_nxt;
      if (timeout) begin
        err_r <= CERR_READ_TIMEOUT;
      end else if (tag_err) begin
        err_r <= CERR_TAG;
      end
    end
  end

  assign o_valid = s2_valid_r;
  assign o_spurious = s2_spurious_r;
  assign o_late = s2_late_r;
  assign o_entry = s2_entry_r;
  assign o_stop = stop_r;
  assign o_err = err_r;

`ifndef SYNTHESIS
  logic [TAG_W-1:0] issue_tag_r;

  // Follow the scheduler's tag numbering
  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      issue_tag_r <= '0;
    end else if (i_rd_issue_valid) begin
      issue_tag_r <= issue_tag_r + 1'b1;
    end
  end

  a_stale_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) stale |-> (spurious && !accept && !tag_err));
  a_issue_tag :
  assert property (@(posedge clk) disable iff (!rst_n || i_start)
                   i_rd_issue_valid |-> (i_rd_issue.tag == issue_tag_r));
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) q_push |-> q_ready);
  a_accept_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> (q_valid && !stop_r));
  a_start_keeps_spurious :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (i_start && spurious) |=> (s2_spurious_r && !s2_valid_r));
`endif

endmodule
