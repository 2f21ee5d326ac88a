// Command scheduler

module aq_sched
  import aq_pkg::*;
  import aq_sched_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the timing, re-read and ECC fields are used here
    input  cfg_t                         i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         i_start,
    input  logic        [     GEN_W-1:0] i_tag_gen,
    input  logic                         i_abort,
    input  logic                         i_isolate,
    input  logic                         i_op_valid,
    output logic                         o_op_ready,
    input  chan_op_t                     i_op,
    output logic                         o_rd_issue_valid,
    output rd_issue_t                    o_rd_issue,
    input  logic                         i_rd_room,
    input  logic                         i_reread_valid,
    output logic                         o_reread_ready,
    input  reread_req_t                  i_reread,
    input  logic                         i_release_valid,
    input  word_addr_t                   i_release_addr,
    input  logic                         i_drained,
    input  logic                         i_stop,
    output logic                         o_row_valid,
    input  logic                         i_row_ready,
    output row_cmd_e                     o_row_cmd,
    output logic        [    BANK_W-1:0] o_row_bank,
    output logic        [     ROW_W-1:0] o_row_addr,
    output logic                         o_col_valid,
    input  logic                         i_col_ready,
    output col_cmd_e                     o_col_cmd,
    output logic        [    BANK_W-1:0] o_col_bank,
    output logic        [     COL_W-1:0] o_col_addr,
    output logic        [    DATA_W-1:0] o_col_wdata,
    output logic        [     ECC_K-1:0] o_col_wcheck,
    output logic                         o_col_bypass,
    output logic        [PORT_TAG_W-1:0] o_col_tag,
    output logic                         o_col_pair,
    output logic                         o_ended,
    output logic                         o_aborted,
    output logic                         o_blocked,
    output logic                         o_pausing,
    output logic                         o_broken_pair,
    output logic                         o_reread_issued
);

  // Fold a word address into a hold-table index
  function automatic logic [HOLD_INDEX_W-1:0] hold_hash(
      input logic [BANK_W-1:0] bank, input logic [ROW_W-1:0] row, input logic [COL_W-1:0] col);
    logic [HOLD_INDEX_W-1:0] index;
    index = HOLD_INDEX_W'(col) ^ row[5:0] ^ row[11:6] ^ HOLD_INDEX_W'(row[ROW_W-1:12]);
    index = index ^ HOLD_INDEX_W'(bank);
    return index;
  endfunction

  // Largest of tRCD, tRP, tRAS, tWR and tRFC, with 0 taken as 1
  function automatic logic [T_RFC_W-1:0] start_gap_need(
      input logic [T_SHORT_W-1:0] t_rcd, input logic [T_SHORT_W-1:0] t_rp,
      input logic [T_SHORT_W-1:0] t_ras, input logic [T_SHORT_W-1:0] t_wr,
      input logic [T_RFC_W-1:0] t_rfc);
    logic [T_RFC_W-1:0] need;
    need = T_RFC_W'(1);
    if (T_RFC_W'(t_rcd) > need) need = T_RFC_W'(t_rcd);
    if (T_RFC_W'(t_rp) > need) need = T_RFC_W'(t_rp);
    if (T_RFC_W'(t_ras) > need) need = T_RFC_W'(t_ras);
    if (T_RFC_W'(t_wr) > need) need = T_RFC_W'(t_wr);
    if (t_rfc > need) need = t_rfc;
    return need;
  endfunction

  // Run state
  logic stopped;
  logic active;
  logic abort_r;
  logic closing_r;
  logic close_begin;
  logic close_prea;
  logic state_unknown_r;
  logic any_open;

  // Window
  entry_t head_entry;
  entry_t partner_entry;
  chan_op_t head_op;
  logic head_valid;
  logic partner_valid;
  logic head_hit;
  logic partner_hit;
  logic win_full;
  logic win_push;
  logic win_pop;
  logic win_flush;
  logic scan_valid;
  logic [BANK_W-1:0] scan_bank;
  logic [ROW_W-1:0] scan_row;

  // Banks
  logic [BANKS-1:0] bank_open;
  logic [BANKS-1:0][ROW_W-1:0] bank_row;
  logic [BANKS-1:0] bank_col_ok_next;
  logic [BANKS-1:0] bank_pre_ok_next;
  logic [BANKS-1:0] bank_act_ok_next;
  logic [BANKS-1:0] bank_act;
  logic [BANKS-1:0] bank_pre;
  logic [BANKS-1:0] bank_wr;
  logic [T_RFC_W-1:0] rfc_r;
  logic rfc_ok_next;
  logic [T_RFC_W-1:0] gap_r;
  logic [T_RFC_W-1:0] gap_need_m1_r;
  logic first_due_r;
  logic gap_ok;
  logic all_pre_ok_next;
  logic all_act_ok_next;

  // Lanes
  logic row_out_valid_r;
  row_slot_t row_out_r;
  logic row_pick_valid;
  row_slot_t row_pick;
  logic row_free;
  logic row_load;
  logic row_hs;
  logic row_out_maint;
  logic col_out_valid_r;
  col_slot_t col_out_r;
  logic col_pick_valid;
  col_slot_t col_pick;
  col_src_e col_src;
  logic col_free;
  logic col_load;
  logic col_hs;
  logic rd_hs;
  logic rd_hs_r;
  logic pair_open_r;
  logic partner_first_r;
  logic blocked_r;
  logic reread_hit;

  // Maintenance
  maint_e maint_r;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the coverage bind
  logic refresh_due;
  /* verilator lint_on UNUSEDSIGNAL */
  logic quiesce;
  logic issue_ok;
  logic drained_ok;
  logic lanes_idle;
  logic lanes_empty;
  logic quiet_done;
  logic pause_last;
  logic pausing;

  // Tags and hold table
  logic [TAG_W-1:0] tag_r;
  logic hold_enable;
  logic head_held;
  logic partner_held;

  // ---------------------------------------------------------------------------
  // Window
  // ---------------------------------------------------------------------------

  assign head_op = head_entry.op;

  // Refuse operations from the first cycle of an isolation
  assign o_op_ready = rst_n && !i_start && active && !stopped && !i_isolate &&
                      (abort_r || !win_full);
  assign win_push = i_op_valid && o_op_ready && !abort_r;
  assign win_flush = abort_r && !pair_open_r;
  assign win_pop = (col_load && (col_src == SRC_HEAD)) || ((maint_r == MAINT_PAUSE) && pause_last);

  aq_sched_window u_window (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_clear        (i_start),
      .i_flush        (win_flush),
      .i_push         (win_push),
      .i_op           (i_op),
      .i_push_index   (hold_hash(i_op.bank, i_op.row, i_op.col)),
      .i_pop          (win_pop),
      .i_bank_open    (bank_open),
      .i_bank_row     (bank_row),
      .o_full         (win_full),
      .o_head         (head_entry),
      .o_partner      (partner_entry),
      .o_head_valid   (head_valid),
      .o_partner_valid(partner_valid),
      .o_head_hit     (head_hit),
      .o_partner_hit  (partner_hit),
      .o_scan_valid   (scan_valid),
      .o_scan_bank    (scan_bank),
      .o_scan_row     (scan_row)
  );

  // ---------------------------------------------------------------------------
  // Banks and global timers
  // ---------------------------------------------------------------------------

  // Bank state and timers follow the handshakes at the port
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign bank_act[b] = row_hs && (row_out_r.cmd == ROW_ACT) && (row_out_r.bank == BANK_W'(b));
    assign bank_pre[b] = row_hs && (((row_out_r.cmd == ROW_PRE) &&
                                     (row_out_r.bank == BANK_W'(b))) ||
                                    (row_out_r.cmd == ROW_PREA));
    assign bank_wr[b] = col_hs && (col_out_r.cmd == COL_WR) && (col_out_r.issue.bank == BANK_W'(b));

    aq_sched_bank u_bank (
        .clk          (clk),
        .rst_n        (rst_n),
        .i_t_rcd      (i_cfg.timing.t_rcd),
        .i_t_ras      (i_cfg.timing.t_ras),
        .i_t_rp       (i_cfg.timing.t_rp),
        .i_t_wr       (i_cfg.timing.t_wr),
        .i_act        (bank_act[b]),
        .i_pre        (bank_pre[b]),
        .i_wr         (bank_wr[b]),
        .i_row        (row_out_r.addr),
        .o_open       (bank_open[b]),
        .o_row        (bank_row[b]),
        .o_col_ok_next(bank_col_ok_next[b]),
        .o_pre_ok_next(bank_pre_ok_next[b]),
        .o_act_ok_next(bank_act_ok_next[b])
    );
  end

  assign all_pre_ok_next = &bank_pre_ok_next;
  assign all_act_ok_next = &bank_act_ok_next;
  assign any_open = |bank_open;

  // The array keeps its rows through an engine reset, so the bank state is
  // unknown until the first PREA.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_unknown_r <= 1'b1;
    end else if (row_hs && (row_out_r.cmd == ROW_PREA)) begin
      state_unknown_r <= 1'b0;
    end
  end

  // Count tRFC from the REF handshake, across tests like the bank timers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rfc_r <= '0;
    end else if (row_hs && (row_out_r.cmd == ROW_REF)) begin
      rfc_r <= (i_cfg.timing.t_rfc == '0) ? '0 : i_cfg.timing.t_rfc - 1'b1;
    end else if (rfc_r != '0) begin
      rfc_r <= rfc_r - 1'b1;
    end
  end

  assign rfc_ok_next = (rfc_r <= T_RFC_W'(1));

  // Count the start gap from the last handshake on either lane
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap_r <= '0;
    end else if (row_hs || col_hs) begin
      gap_r <= T_RFC_W'(1);
    end else if (gap_r != '1) begin
      gap_r <= gap_r + 1'b1;
    end
  end

  // Hold the first command of a test until the gap covers every timing value
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_due_r <= 1'b0;
    end else if (i_start) begin
      first_due_r <= 1'b1;
    end else if (row_hs || col_hs) begin
      first_due_r <= 1'b0;
    end
  end

  // Register the gap needed, to keep the maximum off the decision path. The
  // timing values are static from the start, and a decision in the start cycle is dropped.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap_need_m1_r <= '1;
    end else begin
      gap_need_m1_r <= start_gap_need(
          i_cfg.timing.t_rcd,
          i_cfg.timing.t_rp,
          i_cfg.timing.t_ras,
          i_cfg.timing.t_wr,
          i_cfg.timing.t_rfc
      ) - 1'b1;
    end
  end

  // No handshake comes between the decision and the first command, so the
  // gap in the next cycle is gap_r + 1.
  assign gap_ok = !first_due_r || (gap_r >= gap_need_m1_r);

  // ---------------------------------------------------------------------------
  // Refresh, pause and drain
  // ---------------------------------------------------------------------------

  aq_sched_maint u_maint (
      .clk              (clk),
      .rst_n            (rst_n),
      .i_start          (i_start),
      .i_start_prea     (state_unknown_r || any_open || (row_hs && (row_out_r.cmd == ROW_ACT))),
      .i_active         (active),
      .i_stopped        (stopped),
      .i_abort          (abort_r),
      .i_close_begin    (close_begin),
      .i_pause_head     (head_valid && (head_op.kind == OPK_PAUSE)),
      .i_pause_length_m1(head_op.data[PAUSE_CNT_W-1:0]),
      .i_drained_ok     (drained_ok),
      .i_reread_valid   (i_reread_valid),
      .i_lanes_idle     (lanes_idle),
      .i_row_out_valid  (row_out_valid_r),
      .i_prea_hs        (row_hs && (row_out_r.cmd == ROW_PREA)),
      .i_ref_hs         (row_hs && (row_out_r.cmd == ROW_REF)),
      .i_t_refi         (i_cfg.timing.t_refi),
      .o_state          (maint_r),
      .o_quiesce        (quiesce),
      .o_refresh_due    (refresh_due),
      .o_pausing        (pausing),
      .o_pause_last     (pause_last)
  );

  // The comparator sees a RD one cycle after its handshake
  assign drained_ok = i_drained && !rd_hs_r && !rd_hs;

  assign issue_ok = active && !stopped && !quiesce;
  assign lanes_idle = !row_out_valid_r && !col_out_valid_r && !pair_open_r;

  // ---------------------------------------------------------------------------
  // Decisions
  // ---------------------------------------------------------------------------

  // Both lanes decide one cycle ahead of the port. A decision is loaded into
  // the lane register only when the register is empty or accepted in this
  // cycle, so every state change of a decision happens at that load.

  assign hold_enable = (i_cfg.reread != '0);
  assign row_out_maint = row_out_valid_r && ((row_out_r.cmd == ROW_PREA) ||
                                             (row_out_r.cmd == ROW_REF));
  assign reread_hit = bank_open[i_reread.bank] && (bank_row[i_reread.bank] == i_reread.row);

  aq_sched_col u_col (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_issue_ok        (issue_ok),
      .i_stopped         (stopped),
      .i_abort           (abort_r),
      .i_pair_open       (pair_open_r),
      .i_head            (head_op),
      .i_partner         (partner_entry.op),
      .i_head_valid      (head_valid),
      .i_partner_valid   (partner_valid),
      .i_head_hit        (head_hit),
      .i_partner_hit     (partner_hit),
      .i_head_held       (head_held),
      .i_partner_held    (partner_held),
      .i_hold_enable     (hold_enable),
      .i_bypass          (!i_cfg.ecc_on),
      .i_bank_col_ok_next(bank_col_ok_next),
      .i_rfc_ok_next     (rfc_ok_next),
      .i_gap_ok          (gap_ok),
      .i_rd_room         (i_rd_room),
      .i_reread_valid    (i_reread_valid),
      .i_reread          (i_reread),
      .i_reread_hit      (reread_hit),
      .i_row_out_valid   (row_out_valid_r),
      .i_row_out_bank    (row_out_r.bank),
      .i_row_out_maint   (row_out_maint),
      .i_col_out_valid   (col_out_valid_r),
      .i_col_out_rd      (col_out_r.cmd == COL_RD),
      .i_col_out_reread  (col_out_r.issue.reread),
      .i_tag             (tag_r),
      .o_pick_valid      (col_pick_valid),
      .o_pick            (col_pick),
      .o_src             (col_src)
  );

  aq_sched_row u_row (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_issue_ok        (issue_ok),
      .i_stopped         (stopped),
      .i_abort           (abort_r),
      .i_maint           (maint_r),
      .i_close_prea      (close_prea),
      .i_lanes_idle      (lanes_idle),
      .i_reread_valid    (i_reread_valid),
      .i_reread_bank     (i_reread.bank),
      .i_reread_row      (i_reread.row),
      .i_reread_hit      (reread_hit),
      .i_scan_valid      (scan_valid),
      .i_scan_bank       (scan_bank),
      .i_scan_row        (scan_row),
      .i_bank_open       (bank_open),
      .i_bank_pre_ok_next(bank_pre_ok_next),
      .i_bank_act_ok_next(bank_act_ok_next),
      .i_all_pre_ok_next (all_pre_ok_next),
      .i_all_act_ok_next (all_act_ok_next),
      .i_rfc_ok_next     (rfc_ok_next),
      .i_gap_ok          (gap_ok),
      .i_pair_open       (pair_open_r),
      .i_col_pick_valid  (col_pick_valid),
      .i_col_pick_pair   (col_pick.pair),
      .i_col_pick_bank   (col_pick.issue.bank),
      .i_col_out_valid   (col_out_valid_r),
      .i_col_out_paired  (col_out_r.pair || col_out_r.partner),
      .i_col_out_bank    (col_out_r.issue.bank),
      .i_row_out_valid   (row_out_valid_r),
      .i_row_out_bank    (row_out_r.bank),
      .i_row_out_maint   (row_out_maint),
      .o_pick_valid      (row_pick_valid),
      .o_pick            (row_pick)
  );

  // ---------------------------------------------------------------------------
  // Lane registers
  // ---------------------------------------------------------------------------

  assign row_hs   = row_out_valid_r && i_row_ready;
  assign row_free = !row_out_valid_r || i_row_ready;
  assign row_load = row_pick_valid && row_free;
  assign col_hs   = col_out_valid_r && i_col_ready;
  assign col_free = !col_out_valid_r || i_col_ready;
  assign col_load = col_pick_valid && col_free;
  assign rd_hs    = col_hs && (col_out_r.cmd == COL_RD);

  // Load a decision or keep the presented command until it is accepted. An
  // isolated port is taken to be dead, so its commands are withdrawn.
  always_ff @(posedge clk) begin
    if (!rst_n || i_start || i_isolate) begin
      row_out_valid_r <= 1'b0;
      col_out_valid_r <= 1'b0;
    end else begin
      row_out_valid_r <= row_load || (row_out_valid_r && !i_row_ready);
      col_out_valid_r <= col_load || (col_out_valid_r && !i_col_ready);
    end
  end

  always_ff @(posedge clk) begin
    if (row_load) begin
      row_out_r <= row_pick;
    end
    if (col_load) begin
      col_out_r <= col_pick;
    end
  end

  assign o_row_valid = row_out_valid_r;
  assign o_row_cmd = row_out_r.cmd;
  assign o_row_bank = row_out_r.bank;
  assign o_row_addr = row_out_r.addr;
  assign o_col_valid = col_out_valid_r;
  assign o_col_cmd = col_out_r.cmd;
  assign o_col_bank = col_out_r.issue.bank;
  assign o_col_addr = col_out_r.issue.col;
  assign o_col_wdata = col_out_r.issue.expected[DATA_W-1:0];
  assign o_col_wcheck = col_out_r.issue.expected[CW_W-1:DATA_W];
  assign o_col_bypass = col_out_r.bypass;
  assign o_col_tag = {i_tag_gen, col_out_r.issue.tag};
  assign o_col_pair = col_out_r.pair;
  assign o_rd_issue = col_out_r.issue;
  assign o_rd_issue_valid = rd_hs;
  assign o_reread_ready = col_hs && col_out_r.issue.reread;
  assign o_reread_issued = o_reread_ready;

  // Tags, pair state and the blocked flag
  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      pair_open_r     <= 1'b0;
      partner_first_r <= 1'b0;
      rd_hs_r         <= 1'b0;
      blocked_r       <= 1'b0;
      tag_r           <= '0;
    end else begin
      if (close_begin) begin
        pair_open_r <= 1'b0;
      end else if (col_load) begin
        pair_open_r <= col_pick.pair;
      end
      partner_first_r <= col_load && col_pick.partner;
      rd_hs_r <= rd_hs;
      blocked_r <= (row_out_valid_r && !i_row_ready) || (col_out_valid_r && !i_col_ready);
      if (col_load && (col_pick.cmd == COL_RD)) begin
        tag_r <= tag_r + 1'b1;
      end
    end
  end

  // The partner is loaded in the cycle of the first's handshake
  assign o_broken_pair = col_out_valid_r && col_out_r.partner && partner_first_r && !i_col_ready;

  aq_sched_hold #(
      .INDEX_W(HOLD_INDEX_W)
  ) u_hold (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_clear        (i_start),
      .i_inc          (col_load && (col_src == SRC_HEAD) && (col_pick.cmd == COL_RD)),
      .i_inc_index    (head_entry.hold_index),
      .i_dec          (i_release_valid),
      .i_dec_index    (hold_hash(i_release_addr.bank, i_release_addr.row, i_release_addr.col)),
      .i_head_index   (head_entry.hold_index),
      .i_partner_index(partner_entry.hold_index),
      .o_head_busy    (head_held),
      .o_partner_busy (partner_held)
  );

  // ---------------------------------------------------------------------------
  // Run state
  // ---------------------------------------------------------------------------

  assign quiet_done  = drained_ok && !i_reread_valid && lanes_idle && (maint_r == MAINT_IDLE);
  assign lanes_empty = !row_out_valid_r && !col_out_valid_r;

  aq_sched_run u_run (
      .clk              (clk),
      .rst_n            (rst_n),
      .i_start          (i_start),
      .i_abort          (i_abort),
      .i_stop           (i_stop),
      .i_isolate        (i_isolate),
      .i_quiet_done     (quiet_done),
      .i_lanes_empty    (lanes_empty),
      .i_head_valid     (head_valid),
      .i_head_end       (head_op.kind == OPK_END),
      .i_any_open       (any_open),
      .i_all_pre_ok_next(all_pre_ok_next),
      .i_all_act_ok_next(all_act_ok_next),
      .i_rfc_ok_next    (rfc_ok_next),
      .i_gap_ok         (gap_ok),
      .o_active         (active),
      .o_stopped        (stopped),
      .o_abort          (abort_r),
      .o_closing        (closing_r),
      .o_close_begin    (close_begin),
      .o_close_prea     (close_prea),
      .o_ended          (o_ended),
      .o_aborted        (o_aborted)
  );

  assign o_pausing = pausing;
  assign o_blocked = blocked_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  localparam int unsigned SINCE_W = 12;

  logic [BANKS-1:0][SINCE_W-1:0] since_act_r;
  logic [BANKS-1:0][SINCE_W-1:0] since_pre_r;
  logic [BANKS-1:0][SINCE_W-1:0] since_wr_r;
  logic [BANKS-1:0] shadow_open_r;
  logic [BANKS-1:0][ROW_W-1:0] shadow_row_r;
  logic [SINCE_W-1:0] since_prea_r;
  logic [SINCE_W-1:0] since_ref_r;
  logic [TAG_W-1:0] shadow_tag_r;
  logic shadow_unknown_r;
  logic act_hs;
  logic pre_hs;
  logic prea_hs;
  logic ref_hs;
  logic [BANKS-1:0][T_SHORT_W-1:0] need_rcd_r;
  logic [BANKS-1:0][T_SHORT_W-1:0] need_ras_r;
  logic [BANKS-1:0][T_SHORT_W-1:0] need_rp_r;
  logic [BANKS-1:0][T_SHORT_W-1:0] need_wr_r;
  logic [T_SHORT_W-1:0] need_prea_rp_r;
  logic [T_RFC_W-1:0] need_rfc_r;

  function automatic logic [SINCE_W-1:0] age(input logic [SINCE_W-1:0] count);
    return (count == '1) ? count : count + 1'b1;
  endfunction

  // Independent handshake clocks for the timing rules, kept across tests
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_act_r      <= '1;
      since_pre_r      <= '1;
      since_wr_r       <= '1;
      shadow_open_r    <= '0;
      since_prea_r     <= '1;
      since_ref_r      <= '1;
      shadow_tag_r     <= '0;
      shadow_unknown_r <= 1'b1;
      need_rcd_r       <= '0;
      need_ras_r       <= '0;
      need_rp_r        <= '0;
      need_wr_r        <= '0;
      need_prea_rp_r   <= '0;
      need_rfc_r       <= '0;
    end else begin
      if (prea_hs) begin
        shadow_unknown_r <= 1'b0;
      end
      if (i_start) begin
        shadow_tag_r <= '0;
      end else if (rd_hs) begin
        shadow_tag_r <= shadow_tag_r + 1'b1;
      end
      for (int b = 0; b < BANKS; b++) begin
        since_act_r[b] <= age(since_act_r[b]);
        since_pre_r[b] <= age(since_pre_r[b]);
        since_wr_r[b]  <= age(since_wr_r[b]);
        if (row_hs && (o_row_cmd == ROW_ACT) && (o_row_bank == BANK_W'(b))) begin
          since_act_r[b]   <= SINCE_W'(1);
          shadow_open_r[b] <= 1'b1;
          shadow_row_r[b]  <= o_row_addr;
          need_rcd_r[b]    <= i_cfg.timing.t_rcd;
          need_ras_r[b]    <= i_cfg.timing.t_ras;
        end
        if (row_hs && ((o_row_cmd == ROW_PREA) ||
                       ((o_row_cmd == ROW_PRE) && (o_row_bank == BANK_W'(b))))) begin
          since_pre_r[b]   <= SINCE_W'(1);
          shadow_open_r[b] <= 1'b0;
          need_rp_r[b]     <= i_cfg.timing.t_rp;
        end
        if (col_hs && (o_col_cmd == COL_WR) && (o_col_bank == BANK_W'(b))) begin
          since_wr_r[b] <= SINCE_W'(1);
          need_wr_r[b]  <= i_cfg.timing.t_wr;
        end
      end
      since_prea_r <= (row_hs && (o_row_cmd == ROW_PREA)) ? SINCE_W'(1) : age(since_prea_r);
      since_ref_r  <= (row_hs && (o_row_cmd == ROW_REF)) ? SINCE_W'(1) : age(since_ref_r);
      if (prea_hs) begin
        need_prea_rp_r <= i_cfg.timing.t_rp;
      end
      if (ref_hs) begin
        need_rfc_r <= i_cfg.timing.t_rfc;
      end
    end
  end

  logic [SINCE_W-1:0] since_any_r;
  logic first_pending_r;
  logic [SINCE_W-1:0] start_need;

  // Clock the last handshake of either lane and mark the first command of a test
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_any_r     <= '0;
      first_pending_r <= 1'b0;
    end else begin
      since_any_r <= (row_hs || col_hs) ? SINCE_W'(1) : age(since_any_r);
      if (i_start) begin
        first_pending_r <= 1'b1;
      end else if (row_hs || col_hs) begin
        first_pending_r <= 1'b0;
      end
    end
  end

  always_comb begin
    start_need = SINCE_W'(1);
    for (int k = 0; k < 4; k++) begin
      logic [T_SHORT_W-1:0] value;
      value = (k == 0) ? i_cfg.timing.t_rcd : (k == 1) ? i_cfg.timing.t_rp :
              (k == 2) ? i_cfg.timing.t_ras : i_cfg.timing.t_wr;
      start_need = (SINCE_W'(value) > start_need) ? SINCE_W'(value) : start_need;
    end
    start_need = (SINCE_W'(i_cfg.timing.t_rfc) > start_need) ? SINCE_W'(i_cfg.timing.t_rfc) :
                                                              start_need;
  end

  logic rule_rcd;
  logic rule_ras;
  logic rule_rp;
  logic rule_wr;
  logic rule_rfc;
  logic rule_state;

  assign act_hs  = row_hs && (o_row_cmd == ROW_ACT);
  assign pre_hs  = row_hs && (o_row_cmd == ROW_PRE);
  assign prea_hs = row_hs && (o_row_cmd == ROW_PREA);
  assign ref_hs  = row_hs && (o_row_cmd == ROW_REF);

  always_comb begin
    rule_rcd = !col_hs || (since_act_r[o_col_bank] >= SINCE_W'(need_rcd_r[o_col_bank]));
    rule_ras = !pre_hs || (since_act_r[o_row_bank] >= SINCE_W'(need_ras_r[o_row_bank]));
    rule_wr = !pre_hs || (since_wr_r[o_row_bank] >= SINCE_W'(need_wr_r[o_row_bank]));
    rule_rp = !act_hs || (since_pre_r[o_row_bank] >= SINCE_W'(need_rp_r[o_row_bank]));
    rule_state = !col_hs || (shadow_open_r[o_col_bank] &&
                             (shadow_row_r[o_col_bank] == col_out_r.issue.row));
    for (int b = 0; b < BANKS; b++) begin
      if (prea_hs && ((since_act_r[b] < SINCE_W'(need_ras_r[b])) ||
                      (since_wr_r[b] < SINCE_W'(need_wr_r[b])))) begin
        rule_ras = 1'b0;
      end
    end
    rule_rp  = rule_rp && (!ref_hs || (since_prea_r >= SINCE_W'(need_prea_rp_r)));
    rule_rfc = !(row_hs || col_hs) || (since_ref_r >= SINCE_W'(need_rfc_r));
    if (act_hs && shadow_open_r[o_row_bank]) begin
      rule_state = 1'b0;
    end
    if (ref_hs && (shadow_open_r != '0)) begin
      rule_state = 1'b0;
    end
  end

  a_rcd :
  assert property (@(posedge clk) disable iff (!rst_n) rule_rcd);
  a_ras :
  assert property (@(posedge clk) disable iff (!rst_n) rule_ras);
  a_wr_to_pre :
  assert property (@(posedge clk) disable iff (!rst_n) rule_wr);
  a_rp :
  assert property (@(posedge clk) disable iff (!rst_n) rule_rp);
  a_rfc :
  assert property (@(posedge clk) disable iff (!rst_n) rule_rfc);
  a_start_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ((row_hs || col_hs) && first_pending_r) |-> (since_any_r >= start_need));
  a_bank_state :
  assert property (@(posedge clk) disable iff (!rst_n) rule_state);
  a_lanes_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (row_hs && col_hs) |-> ((o_row_cmd == ROW_ACT) || (o_row_cmd == ROW_PRE)) &&
                                          (o_row_bank != o_col_bank));
  a_pair_next :
  assert property (@(posedge clk) disable iff (!rst_n || i_start)
                   (col_hs && o_col_pair && !stopped) |=> o_col_valid || i_start || stopped);
  a_pair_no_row :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (pair_open_r || (o_col_valid && (o_col_pair || col_out_r.partner))) |->
                   !row_hs);
  a_pair_no_reread :
  assert property (@(posedge clk) disable iff (!rst_n) pair_open_r |-> !o_reread_ready);
  a_row_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (o_row_valid && !i_row_ready && !i_start && !i_isolate) |=>
                   i_start || i_isolate || (o_row_valid && $stable(
      o_row_cmd
  ) && $stable(
      o_row_bank
  ) && ((o_row_cmd != ROW_ACT) || $stable(
      o_row_addr
  ))));
  a_col_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (o_col_valid && !i_col_ready && !i_start && !i_isolate) |=>
                   i_start || i_isolate || (o_col_valid && $stable(
      o_col_cmd
  ) && $stable(
      o_col_bank
  ) && $stable(
      o_col_addr
  ) && $stable(
      o_col_pair
  ) && $stable(
      o_col_tag
  ) && $stable(
      o_col_bypass
  ) && ((o_col_cmd != COL_WR) || ($stable(
      o_col_wdata
  ) && $stable(
      o_col_wcheck
  )))));
  a_col_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_col_valid |-> (o_col_bypass == !i_cfg.ecc_on));
  a_pause_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) pausing |-> !o_row_valid && !o_col_valid);
  a_tag_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rd_hs |-> (o_col_tag == {i_tag_gen, shadow_tag_r}));
  // The generation steps only at a start, when nothing is presented
  a_tag_gen_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      i_tag_gen
  ) |-> $past(
      i_start
  ) || !$past(
      rst_n
  ));
  a_partner_present :
  assert property (@(posedge clk) disable iff (!rst_n) pair_open_r |-> head_valid);
  a_rd_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (col_load && (col_pick.cmd == COL_RD) && !col_pick.partner) |-> i_rd_room);
  // The comparator may raise i_rd_room for a waiting re-read alone, so an
  // original RD is never decided while a re-read request is pending
  a_reread_credit_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (col_load && (col_src == SRC_HEAD) && !col_pick.partner) |-> !i_reread_valid);
  a_one_row_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (row_load && row_out_valid_r) |-> (row_pick.bank != o_row_bank) &&
                                                    (row_pick.cmd != ROW_PREA) &&
                                                    (row_pick.cmd != ROW_REF));
  a_no_act_unknown :
  assert property (@(posedge clk) disable iff (!rst_n) act_hs |-> !shadow_unknown_r);
  a_end_precharged :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (o_ended || o_aborted) |-> (shadow_open_r == '0) && !o_row_valid && !o_col_valid);
  a_isolate_withdraws :
  assert property (@(posedge clk) disable iff (!rst_n) i_isolate |=> !o_row_valid && !o_col_valid);
  a_closing_prea_only :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (closing_r && row_load) |-> (row_pick.cmd == ROW_PREA));
  a_closing_no_col :
  assert property (@(posedge clk) disable iff (!rst_n) closing_r |-> !col_load);
  a_blocked_follows :
  assert property (@(posedge clk) disable iff (!rst_n || i_start)
                   ((o_row_valid && !i_row_ready) || (o_col_valid && !i_col_ready)) |=>
                   o_blocked || i_start);
`endif

endmodule
