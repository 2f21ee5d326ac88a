// Response comparator

module aq_cmp
  import aq_pkg::*;
  import aq_cmp_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the read fields are used
    input  cfg_t                          i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          i_start,
    input  logic                          i_isolate,
    input  logic                          i_rd_issue_valid,
    input  rd_issue_t                     i_rd_issue,
    output logic                          o_rd_room,
    input  logic        [ANA_LEVEL_W-1:0] i_ana_level,
    input  logic                          i_rd_valid,
    input  logic        [     DATA_W-1:0] i_rd_data,
    input  logic        [      PAR_W-1:0] i_rd_par,
    input  logic        [ PORT_TAG_W-1:0] i_rd_tag,
    input  logic        [      ECC_K-1:0] i_rd_check,
    input  sev_e                          i_rd_sev,
    input  logic                          i_rd_cpar,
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
    output logic                          o_syn_valid,
    output syn_evt_t                      o_syn,
    output logic                          o_stop,
    output ch_err_e                       o_err,
    output logic        [  DISCARD_W-1:0] o_discard
);

  typedef struct packed {
    logic [CW_W-1:0]  mask;
    logic [POP_W-1:0] popcount;
    logic             parity_err;
  } class_t;

  // Input register
  logic ret_valid_r;
  logic [DATA_W-1:0] ret_data_r;
  logic [PAR_W-1:0] ret_par_r;
  logic [TAG_W-1:0] ret_tag_r;
  logic [GEN_W-1:0] ret_gen_r;
  logic [ECC_K-1:0] ret_check_r;
  sev_e ret_sev_r;
  logic ret_cpar_r;

  // Return check
  logic [OUTSTANDING_W-1:0] q_level;
  logic accept;
  logic accept_original;
  logic s2_valid_r;
  logic s2_spurious_r;
  logic s2_late_r;
  cmp_stage_t s2_entry_r;
  logic [CW_W-1:0] s2_mask;
  logic s2_fail;
  logic s2_parity_err;
  logic [POP_W-1:0] s2_popcount;
  logic [ECC_K-1:0] s2_check;
  sev_e s2_severity;
  logic stop_r;
  ch_err_e err_r;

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
  logic syn_valid;
  syn_evt_t syn;

  // Reports and releases
  logic fail_valid_r;
  fail_rec_t fail_r;
  chan_evt_t evt_r;
  logic release_valid_r;
  word_addr_t release_addr_r;
  logic release_pending_r;
  word_addr_t release_pending_addr_r;
  logic end_r;
  logic syn_valid_r;
  syn_evt_t syn_r;

  // Check each return against the oldest read
  aq_cmp_head u_head (
      .clk(clk),
      .rst_n(rst_n),
      .i_cfg(i_cfg),
      .i_start(i_start),
      .i_rd_issue_valid(i_rd_issue_valid),
      .i_rd_issue(i_rd_issue),
      .i_ret_valid(ret_valid_r),
      .i_ret_data(ret_data_r),
      .i_ret_check(ret_check_r),
      .i_ret_severity(ret_sev_r),
      .i_ret_par(ret_par_r),
      .i_ret_cpar(ret_cpar_r),
      .i_ret_tag(ret_tag_r),
      .i_ret_gen(ret_gen_r),
      .o_level(q_level),
      .o_accept(accept),
      .o_accept_original(accept_original),
      .o_valid(s2_valid_r),
      .o_spurious(s2_spurious_r),
      .o_late(s2_late_r),
      .o_entry(s2_entry_r),
      .o_mask(s2_mask),
      .o_fail(s2_fail),
      .o_parity_err(s2_parity_err),
      .o_popcount(s2_popcount),
      .o_check(s2_check),
      .o_severity(s2_severity),
      .o_stop(stop_r),
      .o_err(err_r)
  );

  // Register the return. Keep a return of the start cycle, because the new test counts it as
  // spurious.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ret_valid_r <= 1'b0;
    end else begin
      ret_valid_r <= i_rd_valid;
    end
  end

  always_ff @(posedge clk) begin
    ret_data_r  <= i_rd_data;
    ret_par_r   <= i_rd_par;
    ret_tag_r   <= i_rd_tag[TAG_W-1:0];
    ret_gen_r   <= i_rd_tag[PORT_TAG_W-1:TAG_W];
    ret_check_r <= i_rd_check;
    ret_sev_r   <= i_rd_sev;
    ret_cpar_r  <= i_rd_cpar;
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

  // Log a syndrome for each compared original read with ECC on
  assign syn_valid = s2_valid_r && i_cfg.ecc_on && !s2_entry_r.reread && s2_entry_r.compare &&
      (s2_severity != SEV_NONE);

  always_comb begin
    syn.bank = s2_entry_r.addr.bank;
    syn.row = s2_entry_r.addr.row;
    syn.col = s2_entry_r.addr.col;
    syn.severity = s2_severity;
    syn.syndrome = s2_check;
    syn.parity_err = s2_parity_err;
    syn.pattern = s2_entry_r.pattern;
    syn.pc = s2_entry_r.pc;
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
      end_r <= 1'b0;
      syn_valid_r <= 1'b0;
    end else begin
      fail_valid_r <= rec_valid;
      end_r <= rep_end;
      syn_valid_r <= syn_valid;
    end
  end

  // Drop all events at a start but a spurious one, which the new test counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt_r <= '0;
    end else if (i_start) begin
      evt_r <= '{spurious: evt.spurious, default: 1'b0};
    end else begin
      evt_r <= evt;
    end
  end

  always_ff @(posedge clk) begin
    if (rec_valid) begin
      fail_r <= rec;
    end
    if (syn_valid) begin
      syn_r <= syn;
    end
  end

  // Grant credit and count discarded reads
  aq_cmp_credit u_credit (
      .clk(clk),
      .rst_n(rst_n),
      .i_start(i_start),
      .i_rd_issue_valid(i_rd_issue_valid),
      .i_rd_issue_reread(i_rd_issue.reread),
      .i_stop(stop_r),
      .i_queue_level(q_level),
      .i_accept(accept),
      .i_accept_original(accept_original),
      .i_end(end_r),
      .i_ana_level(i_ana_level),
      .i_fail_valid(fail_valid_r),
      .i_reread_valid(o_reread_valid),
      .i_class_level(class_level),
      .o_rd_room(o_rd_room),
      .o_discard(o_discard)
  );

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

  assign o_drained = stop_r || ((q_level == '0) && !ret_valid_r && !s2_valid_r && !class_valid
                                && !release_pending_r);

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
  assign o_settled = !ret_valid_r && !s2_valid_r && !fail_valid_r && !syn_valid_r &&
                     (stop_r ? (settle_r == '0) : ((q_level == '0) && !class_valid));

  assign o_fail_valid = fail_valid_r;
  assign o_fail = fail_r;
  assign o_evt = evt_r;
  assign o_syn_valid = syn_valid_r;
  assign o_syn = syn_r;
  assign o_release_valid = release_valid_r;
  assign o_release_addr = release_addr_r;
  assign o_stop = stop_r;
  assign o_err = err_r;

`ifndef SYNTHESIS
  logic [CREDIT_W-1:0] unreleased_r;
  logic issue_original;
  logic compared_original;
  chan_evt_t kept_evt;

  assign issue_original = i_rd_issue_valid && !stop_r && !i_rd_issue.reread;

  // A return stays in the compare stage for one cycle, so an event tied to
  // that cycle is the only one of its read
  assign compared_original = s2_valid_r && !s2_entry_r.reread && s2_entry_r.compare;

  // Keep only the spurious event across a start
  assign kept_evt = '{spurious: s2_spurious_r, default: 1'b0};

  // Count originals issued and not yet released
  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      unreleased_r <= '0;
    end else begin
      unreleased_r <= unreleased_r + CREDIT_W'(issue_original) - CREDIT_W'(release_valid_r);
    end
  end

  a_class_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) class_push |-> (class_ready && req_ready));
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
  a_flush_after_compare :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> (req_level == class_level));
  a_syn_once_per_compare :
  assert property (@(posedge clk) disable iff (!rst_n) o_syn_valid |-> $past(compared_original));
  a_syn_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) o_syn_valid |-> $past(accept, 2));
  a_syn_ecc_only :
  assert property (@(posedge clk) disable iff (!rst_n) !i_cfg.ecc_on |-> !o_syn_valid);
  a_start_keeps_event :
  assert property (@(posedge clk) disable iff (!rst_n) i_start |=> (evt_r == $past(kept_evt)));
  a_start_return_spurious :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (i_start && i_rd_valid) |=> ##1 s2_spurious_r);
`endif

endmodule
