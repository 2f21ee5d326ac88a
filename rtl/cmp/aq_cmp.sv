// Response comparator

module aq_cmp
  import aq_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the read fields are used
    input  cfg_t                          i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          i_start,
    input  logic        [      GEN_W-1:0] i_tag_gen,
    input  logic                          i_isolate,
    input  logic                          i_rd_issue_valid,
    input  rd_issue_t                     i_rd_issue,
    output logic                          o_rd_room,
    input  logic        [ANA_LEVEL_W-1:0] i_ana_level,
    input  logic                          i_rd_valid,
    input  logic        [     DATA_W-1:0] i_rd_data,
    input  logic        [      PAR_W-1:0] i_rd_par,
    input  logic        [ PORT_TAG_W-1:0] i_rd_tag,
    output logic                          o_reread_valid,
    input  logic                          i_reread_ready,
    output reread_req_t                   o_reread,
    output logic                          o_release_valid,
    output word_addr_t                    o_release_addr,
    output logic                          o_drained,
    output logic                          o_settled,
    output logic                          o_fail_valid,
    output fail_rec_t                     o_fail,
    output chan_evt_t                     o_evt,
    output logic                          o_stop,
    output ch_err_e                       o_err,
    output logic        [  DISCARD_W-1:0] o_discard
);

  localparam int unsigned TIME_W = TIMEOUT_W + 1;
  localparam int unsigned CREDIT_W = OUTSTANDING_W + 2;
  localparam int unsigned CREDIT_MARGIN = 2;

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

  typedef struct packed {
    word_addr_t           addr;
    logic [DATA_W-1:0]    expected;
    logic                 compare;
    logic                 reread_ok;
    logic                 reread;
    logic [PAT_IDX_W-1:0] pattern;
    logic [PC_W-1:0]      pc;
  } stage_t;

  typedef struct packed {
    logic [DATA_W-1:0] mask;
    logic [POP_W-1:0]  popcount;
    logic              parity_err;
  } class_t;

  // Cycle stamps
  logic [TIME_W-1:0] now_r;
  logic [TIME_W-1:0] port_time_r;

  // Queue
  entry_t issue_entry;
  entry_t head;
  logic q_push;
  logic q_pop;
  logic q_ready;
  logic q_valid;
  logic [OUTSTANDING_W-1:0] q_level;
  logic [CREDIT_W-1:0] q_level_nxt;
  logic [TAG_W-1:0] head_tag_r;

  // Input register
  logic ret_valid_r;
  logic [DATA_W-1:0] ret_data_r;
  logic [PAR_W-1:0] ret_par_r;
  logic [TAG_W-1:0] ret_tag_r;
  logic [GEN_W-1:0] ret_gen_r;

  // First stage decisions
  logic [TIME_W-1:0] age;
  logic outstanding;
  logic stale;
  logic timeout;
  logic tag_err;
  logic accept;
  logic spurious;

  // Second stage
  logic s2_valid_r;
  logic s2_spurious_r;
  logic s2_late_r;
  stage_t s2_entry_r;
  logic [DATA_W-1:0] s2_mask;
  logic s2_fail;
  logic s2_parity_err;
  logic [POP_W-1:0] s2_popcount;

  // Classing
  class_t class_in;
  class_t class_head;
  logic class_push;
  logic class_pop;
  logic class_valid;
  logic class_ready;
  logic [OUTSTANDING_W-1:0] class_level;
  logic [REREAD_W-1:0] class_count_r;
  logic stable_r;
  logic reread_match;
  reread_req_t req_in;
  logic req_valid;
  logic req_ready;
  logic req_pop;
  logic [OUTSTANDING_W-1:0] req_level;
  logic [REREAD_W-1:0] req_count_r;
  logic req_shown_r;
  logic req_fire;
  logic req_last;

  // Isolation and settling
  logic isolated_r;
  logic flush;
  logic [TIME_W:0] settle_r;

  // Outcome of the second stage
  logic rec_valid;
  fail_rec_t rec;
  chan_evt_t evt;
  logic rep_release;
  logic rep_end;

  // Outputs and credit
  logic fail_valid_r;
  fail_rec_t fail_r;
  chan_evt_t evt_r;
  logic release_valid_r;
  word_addr_t release_addr_r;
  logic release_pending_r;
  word_addr_t release_pending_addr_r;
  logic end_r;
  logic stop_r;
  ch_err_e err_r;
  logic stop_nxt;
  logic [CREDIT_W-1:0] reserved_r;
  logic [CREDIT_W-1:0] reserved_nxt;
  logic [CREDIT_W-1:0] analyzer_need;
  logic queue_ok_r;
  logic analyzer_ok_r;
  logic issue_original;

  // Discarded reads
  logic [CREDIT_W-1:0] originals_r;
  logic stop_seen_r;
  logic late_original;
  logic [DISCARD_W-1:0] discard_nxt;
  logic [DISCARD_W-1:0] discard_r;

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
    issue_entry.addr.bank = i_rd_issue.bank;
    issue_entry.addr.row = i_rd_issue.row;
    issue_entry.addr.col = i_rd_issue.col;
    issue_entry.expected = i_rd_issue.expected;
    issue_entry.compare = i_rd_issue.compare;
    issue_entry.reread_ok = i_rd_issue.reread_ok;
    issue_entry.reread = i_rd_issue.reread;
    issue_entry.pattern = i_rd_issue.pattern;
    issue_entry.pc = i_rd_issue.pc;
    issue_entry.issued = now_r;
  end

  assign q_push = i_rd_issue_valid && !stop_r;
  assign issue_original = q_push && !i_rd_issue.reread;

  aq_cmp_fifo #(
      .WIDTH  ($bits(entry_t)),
      .DEPTH  (OUTSTANDING),
      .MACRO  ("fakeregfile_128x64"),
      .LEVEL_W(OUTSTANDING_W)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .i_flush(i_start),
      .i_valid(q_push),
      .o_ready(q_ready),
      .i_data(issue_entry),
      .o_valid(q_valid),
      .i_ready(q_pop),
      .o_data(head),
      .o_level(q_level)
  );

  // Register the return
  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      ret_valid_r <= 1'b0;
    end else begin
      ret_valid_r <= i_rd_valid;
    end
  end

  always_ff @(posedge clk) begin
    ret_data_r <= i_rd_data;
    ret_par_r  <= i_rd_par;
    ret_tag_r  <= i_rd_tag[TAG_W-1:0];
    ret_gen_r  <= i_rd_tag[PORT_TAG_W-1:TAG_W];
  end

  // Count the head's tag instead of storing it, which keeps a queue entry
  // within two macros. Tags are issue numbers modulo 128 from the start.
  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      head_tag_r <= '0;
    end else if (q_pop) begin
      head_tag_r <= head_tag_r + 1'b1;
    end
  end

  // Drop a return of an earlier test before anything else. It only counts as spurious.
  assign stale = ret_valid_r && (ret_gen_r != i_tag_gen);

  // Check the return against the head. A head pushed in the return's own
  // cycle has age 0 and is not outstanding yet.
  assign age = port_time_r - head.issued;
  assign outstanding = q_valid && (age != '0);
  assign timeout = !stop_r && outstanding && (age > TIME_W'(i_cfg.rd_timeout));
  assign tag_err = !stop_r && !timeout && ret_valid_r && !stale && outstanding &&
      (ret_tag_r != head_tag_r);
  assign accept = !stop_r && !timeout && ret_valid_r && !stale && outstanding &&
      (ret_tag_r == head_tag_r);
  assign spurious = ret_valid_r && !accept && !tag_err;
  assign q_pop = accept;
  assign stop_nxt = stop_r || timeout || tag_err;

  aq_cmp_diff u_diff (
      .clk(clk),
      .i_load(accept),
      .i_data(ret_data_r),
      .i_expected(head.expected),
      .i_par(ret_par_r),
      .o_mask(s2_mask),
      .o_fail(s2_fail),
      .o_parity_err(s2_parity_err),
      .o_popcount(s2_popcount)
  );

  // Second stage registers
  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      s2_valid_r <= 1'b0;
      s2_spurious_r <= 1'b0;
    end else begin
      s2_valid_r <= accept;
      s2_spurious_r <= spurious;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      s2_entry_r <= '{
          addr: head.addr,
          expected: head.expected,
          compare: head.compare,
          reread_ok: head.reread_ok,
          reread: head.reread,
          pattern: head.pattern,
          pc: head.pc
      };
      s2_late_r <= (age > TIME_W'(i_cfg.rd_latency));
    end
  end

  // Compare a re-read with the original mask of the oldest word in classing
  assign reread_match = (s2_mask == class_head.mask);

  // Decide the outcome
  always_comb begin
    rec_valid = 1'b0;
    rec.bank = s2_entry_r.addr.bank;
    rec.row = s2_entry_r.addr.row;
    rec.col = s2_entry_r.addr.col;
    rec.mask = s2_mask;
    rec.popcount = s2_popcount;
    rec.pattern = s2_entry_r.pattern;
    rec.pc = s2_entry_r.pc;
    rec.fclass = CLS_NONE;
    rec.parity_err = s2_parity_err;
    evt = '0;
    rep_release = 1'b0;
    rep_end = 1'b0;
    class_push = 1'b0;
    class_pop = 1'b0;

    evt.spurious = s2_spurious_r;
    if (s2_valid_r) begin
      evt.parity_err = s2_parity_err;
      evt.late = s2_late_r;
      if (s2_entry_r.reread) begin
        evt.reread = 1'b1;
        if (class_count_r == i_cfg.reread - 1'b1) begin
          class_pop = 1'b1;
          rec_valid = 1'b1;
          rep_end = 1'b1;
          rec.mask = class_head.mask;
          rec.popcount = class_head.popcount;
          rec.parity_err = class_head.parity_err;
          if (stable_r && reread_match) begin
            rec.fclass = CLS_STABLE;
          end else begin
            rec.fclass = CLS_INTERMITTENT;
            evt.intermittent = 1'b1;
          end
        end
      end else if (!s2_entry_r.compare || !s2_fail) begin
        rep_release = 1'b1;
        rep_end = 1'b1;
      end else if (i_cfg.reread == '0) begin
        rec_valid = 1'b1;
        rep_release = 1'b1;
        rep_end = 1'b1;
      end else if (!s2_entry_r.reread_ok) begin
        rec_valid = 1'b1;
        rec.fclass = CLS_UNCLASSED;
        rep_release = 1'b1;
        rep_end = 1'b1;
      end else begin
        class_push = 1'b1;
      end
    end else if (flush) begin
      rec_valid = 1'b1;
      class_pop = 1'b1;
      rec.bank = o_reread.bank;
      rec.row = o_reread.row;
      rec.col = o_reread.col;
      rec.mask = class_head.mask;
      rec.popcount = class_head.popcount;
      rec.parity_err = class_head.parity_err;
      rec.pattern = o_reread.pattern;
      rec.pc = o_reread.pc;
      rec.fclass = CLS_UNCLASSED;
    end
  end

  // Words in classing
  assign class_in.mask = s2_mask;
  assign class_in.popcount = s2_popcount;
  assign class_in.parity_err = s2_parity_err;

  aq_cmp_fifo #(
      .WIDTH  ($bits(class_t)),
      .DEPTH  (OUTSTANDING),
      .MACRO  ("fakeregfile_128x64"),
      .LEVEL_W(OUTSTANDING_W)
  ) u_class (
      .clk(clk),
      .rst_n(rst_n),
      .i_flush(i_start),
      .i_valid(class_push),
      .o_ready(class_ready),
      .i_data(class_in),
      .o_valid(class_valid),
      .i_ready(class_pop),
      .o_data(class_head),
      .o_level(class_level)
  );

  // Track the re-read returns of the oldest word
  always_ff @(posedge clk) begin
    if (!rst_n || i_start || flush) begin
      class_count_r <= '0;
      stable_r <= 1'b1;
    end else if (s2_valid_r && s2_entry_r.reread) begin
      if (class_pop) begin
        class_count_r <= '0;
        stable_r <= 1'b1;
      end else begin
        class_count_r <= class_count_r + 1'b1;
        stable_r <= stable_r && reread_match;
      end
    end
  end

  // Re-read requests
  assign req_in.bank = s2_entry_r.addr.bank;
  assign req_in.row = s2_entry_r.addr.row;
  assign req_in.col = s2_entry_r.addr.col;
  assign req_in.expected = s2_entry_r.expected;
  assign req_in.pattern = s2_entry_r.pattern;
  assign req_in.pc = s2_entry_r.pc;

  aq_cmp_fifo #(
      .WIDTH  ($bits(reread_req_t)),
      .DEPTH  (OUTSTANDING),
      .MACRO  ("fakeregfile_128x64"),
      .LEVEL_W(OUTSTANDING_W)
  ) u_request (
      .clk(clk),
      .rst_n(rst_n),
      .i_flush(i_start),
      .i_valid(class_push),
      .o_ready(req_ready),
      .i_data(req_in),
      .o_valid(req_valid),
      .i_ready(req_pop),
      .o_data(o_reread),
      .o_level(req_level)
  );

  // Hold a presented request until it is taken, even across a stop. A new
  // request waits while a classing release is parked, so that only one
  // release can be waiting.
  assign o_reread_valid = req_valid && !release_pending_r && !isolated_r &&
                          (!stop_r || req_shown_r);
  assign req_fire = o_reread_valid && i_reread_ready;
  assign req_last = (req_count_r == i_cfg.reread - 1'b1);
  assign req_pop = (req_fire && req_last) || flush;

  // An isolated channel issues no more re-reads. Once every read it issued is
  // compared, log each word still in classing as unclassed, one a cycle.
  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      isolated_r <= 1'b0;
    end else if (i_isolate) begin
      isolated_r <= 1'b1;
    end
  end

  assign flush = isolated_r && !stop_r && (q_level == '0) && !ret_valid_r && !s2_valid_r &&
                 class_valid && req_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || i_start || flush) begin
      req_count_r <= '0;
      req_shown_r <= 1'b0;
    end else begin
      req_shown_r <= o_reread_valid && !i_reread_ready;
      if (req_fire) begin
        req_count_r <= req_last ? '0 : req_count_r + 1'b1;
      end
    end
  end

  // Give one release a cycle, reports first
  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      release_valid_r   <= 1'b0;
      release_pending_r <= 1'b0;
    end else begin
      release_valid_r <= rep_release || release_pending_r || (req_pop && !flush);
      if (rep_release) begin
        release_pending_r <= release_pending_r || (req_pop && !flush);
      end else if (release_pending_r) begin
        release_pending_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rep_release) begin
      release_addr_r <= s2_entry_r.addr;
    end else if (release_pending_r) begin
      release_addr_r <= release_pending_addr_r;
    end else if (req_pop && !flush) begin
      release_addr_r <= '{bank: o_reread.bank, row: o_reread.row, col: o_reread.col};
    end
    if (req_pop && !flush) begin
      release_pending_addr_r <= '{bank: o_reread.bank, row: o_reread.row, col: o_reread.col};
    end
  end

  // Report registers
  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      fail_valid_r <= 1'b0;
      evt_r <= '0;
      end_r <= 1'b0;
    end else begin
      fail_valid_r <= rec_valid;
      evt_r <= evt;
      end_r <= rep_end;
    end
  end

  always_ff @(posedge clk) begin
    if (rec_valid) begin
      fail_r <= rec;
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

  // Credit for the next cycle
  always_comb begin
    q_level_nxt = CREDIT_W'(q_level) + CREDIT_W'(q_push) - CREDIT_W'(q_pop);
    reserved_nxt = reserved_r + CREDIT_W'(issue_original) - CREDIT_W'(end_r);
    analyzer_need = reserved_nxt + CREDIT_W'(i_ana_level) + CREDIT_W'(fail_valid_r)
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
  assign o_rd_room = !stop_r && queue_ok_r && (analyzer_ok_r || o_reread_valid);

  assign o_drained = stop_r || ((q_level == '0) && !ret_valid_r && !s2_valid_r && !class_valid
                                && !release_pending_r);

  // Count the original reads still in the queue
  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      originals_r <= '0;
    end else begin
      originals_r <= originals_r + CREDIT_W'(issue_original) - CREDIT_W'(accept && !head.reread);
    end
  end

  // Count what the error leaves without a result. By the first stop cycle the last accepted
  // return has reached the class FIFO, and later RDs are no longer queued.
  assign late_original = i_rd_issue_valid && stop_r && !i_rd_issue.reread;

  always_comb begin
    discard_nxt = DISCARD_W'(late_original);
    if (stop_r && !stop_seen_r) begin
      discard_nxt = discard_nxt + DISCARD_W'(originals_r) + DISCARD_W'(class_level);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      stop_seen_r <= 1'b0;
      discard_r   <= '0;
    end else begin
      stop_seen_r <= stop_r;
      discard_r   <= discard_nxt;
    end
  end

  // Count rd_timeout + 1 quiet cycles after every RD handshake and return
  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      settle_r <= '0;
    end else if (i_rd_issue_valid || i_rd_valid) begin
      settle_r <= (TIME_W + 1)'(i_cfg.rd_timeout) + 1'b1;
    end else if (settle_r != '0) begin
      settle_r <= settle_r - 1'b1;
    end
  end

  // Nothing of the test is still to be compared or reported
  assign o_settled = !ret_valid_r && !s2_valid_r && !fail_valid_r &&
                     (stop_r ? (settle_r == '0) : ((q_level == '0) && !class_valid));

  assign o_fail_valid = fail_valid_r;
  assign o_fail = fail_r;
  assign o_evt = evt_r;
  assign o_release_valid = release_valid_r;
  assign o_release_addr = release_addr_r;
  assign o_stop = stop_r;
  assign o_err = err_r;
  assign o_discard = discard_r;

`ifndef SYNTHESIS
  logic [CREDIT_W-1:0] unreleased_r;
  logic [TAG_W-1:0] issue_tag_r;

  // Follow the scheduler's tag numbering
  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      issue_tag_r <= '0;
    end else if (i_rd_issue_valid) begin
      issue_tag_r <= issue_tag_r + 1'b1;
    end
  end

  // Count originals issued and not yet released
  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      unreleased_r <= '0;
    end else begin
      unreleased_r <= unreleased_r + CREDIT_W'(issue_original) - CREDIT_W'(release_valid_r);
    end
  end

  a_stale_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) stale |-> (spurious && !accept && !tag_err));
  a_issue_tag :
  assert property (@(posedge clk) disable iff (!rst_n || i_start)
                   i_rd_issue_valid |-> (i_rd_issue.tag == issue_tag_r));
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) q_push |-> q_ready);
  a_class_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) class_push |-> (class_ready && req_ready));
  a_reserved_bound :
  assert property (@(posedge clk) disable iff (!rst_n) reserved_r <= CREDIT_W'(OUTSTANDING));
  a_release_once :
  assert property (@(posedge clk) disable iff (!rst_n || i_start)
                   release_valid_r |-> (unreleased_r != '0));
  a_record_compared :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rec_valid |-> flush || (s2_valid_r && (s2_entry_r.reread || s2_entry_r.compare)));
  a_reread_has_word :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (s2_valid_r && s2_entry_r.reread) |-> class_valid);
  a_requests_behind_words :
  assert property (@(posedge clk) disable iff (!rst_n) req_level <= class_level);
  a_reread_stable :
  assert property (@(posedge clk) disable iff (!rst_n || i_start)
                   (o_reread_valid && !i_reread_ready) |=> isolated_r || (o_reread_valid && $stable(
      o_reread
  )));
  a_originals_queued :
  assert property (@(posedge clk) disable iff (!rst_n) originals_r <= CREDIT_W'(q_level));
  a_discard_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n) (discard_r != '0) |-> stop_r);
  a_discard_within_reservations :
  assert property (@(posedge clk) disable iff (!rst_n || i_start)
                   (stop_r && !stop_seen_r) |-> ((originals_r + CREDIT_W'(class_level)) <= reserved_r));
  a_flush_after_compare :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> (req_level == class_level));
`endif

endmodule
