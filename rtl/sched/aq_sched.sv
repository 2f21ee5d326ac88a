// Command scheduler

module aq_sched
  import aq_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the timing and re-read fields are used here
    input  cfg_t                     i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     i_start,
    input  logic        [ GEN_W-1:0] i_tag_gen,
    input  logic                     i_abort,
    input  logic                     i_isolate,
    input  logic                     i_op_valid,
    output logic                     o_op_ready,
    input  chan_op_t                 i_op,
    output logic                     o_rd_issue_valid,
    output rd_issue_t                o_rd_issue,
    input  logic                     i_rd_room,
    input  logic                     i_reread_valid,
    output logic                     o_reread_ready,
    input  reread_req_t              i_reread,
    input  logic                     i_release_valid,
    input  word_addr_t               i_release_addr,
    input  logic                     i_drained,
    input  logic                     i_stop,
    output logic                     o_row_valid,
    input  logic                     i_row_ready,
    output row_cmd_e                 o_row_cmd,
    output logic        [BANK_W-1:0] o_row_bank,
    output logic        [ ROW_W-1:0] o_row_addr,
    output logic                     o_col_valid,
    input  logic                     i_col_ready,
    output col_cmd_e                 o_col_cmd,
    output logic        [BANK_W-1:0] o_col_bank,
    output logic        [ COL_W-1:0] o_col_addr,
    output logic        [DATA_W-1:0] o_col_wdata,
    output logic        [PORT_TAG_W-1:0] o_col_tag,
    output logic                     o_col_pair,
    output logic                     o_ended,
    output logic                     o_aborted,
    output logic                     o_blocked,
    output logic                     o_pausing,
    output logic                     o_broken_pair,
    output logic                     o_reread_issued
);

  localparam int unsigned WINDOW = 8;
  localparam int unsigned WIN_IDX_W = $clog2(WINDOW);
  localparam int unsigned WIN_CNT_W = $clog2(WINDOW + 1);
  localparam int unsigned HOLD_INDEX_W = 6;

  typedef struct packed {
    chan_op_t                op;
    logic [HOLD_INDEX_W-1:0] hold_index;
  } entry_t;

  typedef enum logic [2:0] {
    MAINT_IDLE       = 3'd0,
    MAINT_REF_PREA   = 3'd1,
    MAINT_REF        = 3'd2,
    MAINT_PAUSE_PREA = 3'd3,
    MAINT_PAUSE      = 3'd4,
    MAINT_START_PREA = 3'd5
  } maint_e;

  typedef enum logic {
    SRC_HEAD   = 1'b0,
    SRC_REREAD = 1'b1
  } col_src_e;

  // Fold a word address into a hold-table index
  function automatic logic [HOLD_INDEX_W-1:0] hold_hash(
      input logic [BANK_W-1:0] bank, input logic [ROW_W-1:0] row, input logic [COL_W-1:0] col);
    logic [HOLD_INDEX_W-1:0] index;
    index = HOLD_INDEX_W'(col) ^ row[5:0] ^ row[11:6] ^ HOLD_INDEX_W'(row[ROW_W-1:12]);
    index = index ^ HOLD_INDEX_W'(bank);
    return index;
  endfunction

  function automatic logic is_access(input op_kind_e kind);
    return (kind == OPK_READ) || (kind == OPK_WRITE);
  endfunction

  // Lane registers
  typedef struct packed {
    row_cmd_e          cmd;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  addr;
  } row_slot_t;

  typedef struct packed {
    col_cmd_e  cmd;
    logic      pair;
    logic      partner;
    rd_issue_t issue;
  } col_slot_t;

  // Run state
  logic running_r;
  logic ended_r;
  logic aborted_r;
  logic abort_r;
  logic stop_r;
  logic stopped;
  logic active;
  logic closing_r;
  logic isolated_r;
  logic close_begin;
  logic close_prea;
  logic close_done;
  logic state_unknown_r;
  logic any_open;

  // Window
  entry_t [WINDOW-1:0] win_r;
  logic [WIN_CNT_W-1:0] count_r;
  chan_op_t head_op;
  /* verilator lint_off UNUSEDSIGNAL */  // the partner's data is taken from the head a cycle later
  chan_op_t partner_op;
  /* verilator lint_on UNUSEDSIGNAL */
  logic head_valid;
  logic partner_valid;
  logic win_push;
  logic win_pop;
  logic win_flush;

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

  // Maintenance
  maint_e maint_r;
  maint_e maint_nxt;
  logic refresh_due;
  logic refresh_wanted;
  logic quiesce;
  logic issue_ok;
  logic drained_ok;
  logic lanes_idle;
  logic pause_begin;
  logic pause_last;
  logic pausing;

  // Tags and hold table
  logic [TAG_W-1:0] tag_r;
  logic hold_enable;
  logic head_held;
  logic partner_held;

  assign stopped = stop_r || i_stop || i_isolate;
  assign active = running_r && !ended_r && !aborted_r && !closing_r;

  // ---------------------------------------------------------------------------
  // Window
  // ---------------------------------------------------------------------------

  assign head_op = win_r[0].op;
  assign partner_op = win_r[1].op;
  assign head_valid = (count_r != '0);
  assign partner_valid = (count_r > WIN_CNT_W'(1));

  assign o_op_ready = rst_n && !i_start && active && !stopped &&
                      (abort_r || (count_r < WIN_CNT_W'(WINDOW)));
  assign win_push = i_op_valid && o_op_ready && !abort_r;
  assign win_flush = abort_r && !pair_open_r;

  // Shift on pop, append at the tail
  always_ff @(posedge clk) begin
    if (win_pop) begin
      for (int i = 0; i < WINDOW - 1; i++) begin
        win_r[i] <= win_r[i+1];
      end
    end
    if (win_push) begin
      win_r[WIN_IDX_W'(count_r-WIN_CNT_W'(win_pop))].op <= i_op;
      win_r[WIN_IDX_W'(count_r-WIN_CNT_W'(win_pop))].hold_index <= hold_hash(
          i_op.bank, i_op.row, i_op.col
      );
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || i_start || win_flush) begin
      count_r <= '0;
    end else begin
      count_r <= count_r - WIN_CNT_W'(win_pop) + WIN_CNT_W'(win_push);
    end
  end

  // Row hits of the window entries
  logic [WINDOW-1:0] entry_live;
  logic [WINDOW-1:0] entry_hit;
  logic [WINDOW-1:0] entry_same_bank_before;

  always_comb begin
    for (int i = 0; i < WINDOW; i++) begin
      entry_live[i] = (WIN_CNT_W'(i) < count_r) && is_access(win_r[i].op.kind);
      entry_hit[i] = bank_open[win_r[i].op.bank] && (bank_row[win_r[i].op.bank] == win_r[i].op.row);
      entry_same_bank_before[i] = 1'b0;
      for (int j = 0; j < i; j++) begin
        if (win_r[j].op.bank == win_r[i].op.bank) begin
          entry_same_bank_before[i] = 1'b1;
        end
      end
    end
  end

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

  // ---------------------------------------------------------------------------
  // Refresh, pause and drain
  // ---------------------------------------------------------------------------

  aq_sched_refresh u_refresh (
      .clk      (clk),
      .rst_n    (rst_n),
      .i_restart(i_start || (row_hs && (row_out_r.cmd == ROW_REF))),
      .i_t_refi (i_cfg.timing.t_refi),
      .o_due    (refresh_due)
  );

  aq_sched_pause u_pause (
      .clk        (clk),
      .rst_n      (rst_n),
      .i_clear    (i_start || abort_r),
      .i_begin    (pause_begin),
      .i_length_m1(head_op.data[PAUSE_CNT_W-1:0]),
      .o_pausing  (pausing),
      .o_last     (pause_last)
  );

  assign pause_begin = row_hs && (row_out_r.cmd == ROW_PREA) && (maint_r == MAINT_PAUSE_PREA);

  // The comparator sees a RD one cycle after its handshake
  assign drained_ok = i_drained && !rd_hs_r && !rd_hs;

  assign refresh_wanted = refresh_due && active;
  assign quiesce = (maint_r != MAINT_IDLE) || refresh_wanted;
  assign issue_ok = active && !stopped && !quiesce;
  assign lanes_idle = !row_out_valid_r && !col_out_valid_r && !pair_open_r;

  always_comb begin
    maint_nxt = maint_r;
    unique case (maint_r)
      MAINT_IDLE: begin
        if (refresh_wanted && !stopped && !close_begin) begin
          maint_nxt = MAINT_REF_PREA;
        end else if (active && !stopped && !abort_r && head_valid &&
                     (head_op.kind == OPK_PAUSE) && drained_ok && !i_reread_valid &&
                     lanes_idle) begin
          maint_nxt = MAINT_PAUSE_PREA;
        end
      end
      MAINT_REF_PREA: begin
        if (row_hs && (row_out_r.cmd == ROW_PREA)) begin
          maint_nxt = MAINT_REF;
        end
      end
      MAINT_REF: begin
        if (row_hs && (row_out_r.cmd == ROW_REF)) begin
          maint_nxt = MAINT_IDLE;
        end
      end
      MAINT_PAUSE_PREA: begin
        if (pause_begin) begin
          maint_nxt = MAINT_PAUSE;
        end else if (abort_r && !row_out_valid_r) begin
          maint_nxt = MAINT_IDLE;
        end
      end
      MAINT_PAUSE: begin
        if (pause_last || abort_r) begin
          maint_nxt = MAINT_IDLE;
        end
      end
      MAINT_START_PREA: begin
        if (row_hs && (row_out_r.cmd == ROW_PREA)) begin
          maint_nxt = MAINT_IDLE;
        end
      end
      default: maint_nxt = MAINT_IDLE;
    endcase
  end

  // Begin a test with a PREA while a bank may be open
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      maint_r <= MAINT_IDLE;
    end else if (i_start) begin
      maint_r <= (state_unknown_r || any_open || (row_hs && (row_out_r.cmd == ROW_ACT))) ?
          MAINT_START_PREA : MAINT_IDLE;
    end else begin
      maint_r <= maint_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Column decision
  // ---------------------------------------------------------------------------

  // Both lanes decide one cycle ahead of the port. A decision is loaded into
  // the lane register only when the register is empty or accepted in this
  // cycle, so every state change of a decision happens at that load.

  logic row_out_maint;
  logic head_is_pair;
  logic head_single_ok;
  logic partner_ok;
  logic pair_ok;
  logic head_ok;
  logic reread_hit;
  logic reread_ok;
  logic row_blocks_head;
  logic row_blocks_reread;

  assign hold_enable = (i_cfg.reread != '0);
  assign row_out_maint = row_out_valid_r && ((row_out_r.cmd == ROW_PREA) ||
                                             (row_out_r.cmd == ROW_REF));
  assign reread_hit = bank_open[i_reread.bank] && (bank_row[i_reread.bank] == i_reread.row);

  // A pending PREA or REF, or a pending row command to the same bank, blocks the column lane
  assign row_blocks_head = row_out_maint || (row_out_valid_r && (row_out_r.bank == head_op.bank));
  assign row_blocks_reread = row_out_maint ||
                             (row_out_valid_r && (row_out_r.bank == i_reread.bank));

  // A pair whose partner is a pause or the end marker goes out alone
  assign head_is_pair = head_op.pair_first && partner_valid && is_access(partner_op.kind);

  assign head_single_ok = head_valid && is_access(
      head_op.kind
  ) && entry_hit[0] && bank_col_ok_next[head_op.bank] && rfc_ok_next && !row_blocks_head &&
      ((head_op.kind == OPK_READ) ? i_rd_room : !(hold_enable && head_held));

  assign partner_ok = entry_hit[1] && bank_col_ok_next[partner_op.bank] &&
                      ((partner_op.kind == OPK_READ) ? i_rd_room :
                                                       !(hold_enable && partner_held));

  // A RD pair needs two result entries beyond a RD that is still presented,
  // and i_rd_room promises only two, so such a pair waits for the lane.
  assign pair_ok = partner_ok && !row_out_valid_r &&
                   !((head_op.kind == OPK_READ) && (partner_op.kind == OPK_READ) &&
                     col_out_valid_r && (col_out_r.cmd == COL_RD));

  assign head_ok = head_single_ok &&
                   (head_is_pair ? pair_ok : (!head_op.pair_first || partner_valid));

  // The comparator keeps a re-read request until its RD handshake, so a
  // request whose RD waits in the lane is not taken a second time.
  assign reread_ok = reread_hit && bank_col_ok_next[i_reread.bank] && rfc_ok_next && i_rd_room &&
                     !row_blocks_reread && !(col_out_valid_r && col_out_r.issue.reread);

  // Pick the partner, a re-read or the head
  always_comb begin
    col_pick_valid   = 1'b0;
    col_src          = SRC_HEAD;
    col_pick.pair    = 1'b0;
    col_pick.partner = 1'b0;
    if (pair_open_r) begin
      col_pick_valid   = !stopped && head_valid;
      col_pick.partner = 1'b1;
    end else if (issue_ok && i_reread_valid) begin
      col_pick_valid = reread_ok;
      col_src        = SRC_REREAD;
    end else if (issue_ok && !abort_r) begin
      col_pick_valid = head_ok;
      col_pick.pair  = head_is_pair;
    end
  end

  // Fill the command from the head or the re-read request
  always_comb begin
    col_pick.issue     = '0;
    col_pick.issue.tag = tag_r;
    if (col_src == SRC_REREAD) begin
      col_pick.cmd             = COL_RD;
      col_pick.issue.bank      = i_reread.bank;
      col_pick.issue.row       = i_reread.row;
      col_pick.issue.col       = i_reread.col;
      col_pick.issue.expected  = i_reread.expected;
      col_pick.issue.compare   = 1'b1;
      col_pick.issue.reread_ok = 1'b0;
      col_pick.issue.reread    = 1'b1;
      col_pick.issue.pattern   = i_reread.pattern;
      col_pick.issue.pc        = i_reread.pc;
    end else begin
      col_pick.cmd             = (head_op.kind == OPK_WRITE) ? COL_WR : COL_RD;
      col_pick.issue.bank      = head_op.bank;
      col_pick.issue.row       = head_op.row;
      col_pick.issue.col       = head_op.col;
      col_pick.issue.expected  = head_op.data;
      col_pick.issue.compare   = head_op.compare;
      col_pick.issue.reread_ok = head_op.reread_ok;
      col_pick.issue.reread    = 1'b0;
      col_pick.issue.pattern   = head_op.pattern;
      col_pick.issue.pc        = head_op.pc;
    end
  end

  // ---------------------------------------------------------------------------
  // Row decision
  // ---------------------------------------------------------------------------

  logic scan_found;
  logic [WIN_IDX_W-1:0] scan_index;
  logic row_target_valid;
  logic [BANK_W-1:0] row_target_bank;
  logic [ROW_W-1:0] row_target_row;
  logic row_bank_ok;
  logic row_clear;
  logic maint_prea;
  logic maint_ref;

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

  // A pending re-read takes the row lane before the window
  always_comb begin
    if (i_reread_valid) begin
      row_target_valid = !reread_hit;
      row_target_bank  = i_reread.bank;
      row_target_row   = i_reread.row;
    end else begin
      row_target_valid = scan_found && !entry_same_bank_before[scan_index] && !abort_r;
      row_target_bank  = win_r[scan_index].op.bank;
      row_target_row   = win_r[scan_index].op.row;
    end
  end

  assign row_bank_ok = bank_open[row_target_bank] ? bank_pre_ok_next[row_target_bank] :
                                                    bank_act_ok_next[row_target_bank];

  // Keep clear of every pair, of the banks that either lane holds or is about
  // to load, and of a PREA or REF still presented
  assign row_clear = !pair_open_r && !(col_out_valid_r && (col_out_r.pair || col_out_r.partner)) &&
                     !(col_pick_valid && col_pick.pair) &&
                     !(col_pick_valid && (col_pick.issue.bank == row_target_bank)) &&
                     !(col_out_valid_r && (col_out_r.issue.bank == row_target_bank)) &&
                     !row_out_maint && !(row_out_valid_r && (row_out_r.bank == row_target_bank));

  assign maint_prea = ((maint_r == MAINT_REF_PREA) || (maint_r == MAINT_START_PREA) ||
                       ((maint_r == MAINT_PAUSE_PREA) && !abort_r)) &&
                      !stopped && lanes_idle && all_pre_ok_next && rfc_ok_next;
  assign maint_ref = (maint_r == MAINT_REF) && !stopped && lanes_idle && all_act_ok_next &&
                     rfc_ok_next;

  always_comb begin
    row_pick_valid = 1'b0;
    row_pick.cmd   = bank_open[row_target_bank] ? ROW_PRE : ROW_ACT;
    row_pick.bank  = row_target_bank;
    row_pick.addr  = row_target_row;
    if (maint_prea || close_prea) begin
      row_pick_valid = 1'b1;
      row_pick.cmd   = ROW_PREA;
    end else if (maint_ref) begin
      row_pick_valid = 1'b1;
      row_pick.cmd   = ROW_REF;
    end else begin
      row_pick_valid = issue_ok && row_target_valid && rfc_ok_next && row_bank_ok && row_clear;
    end
  end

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
  assign o_col_wdata = col_out_r.issue.expected;
  assign o_col_tag = {i_tag_gen, col_out_r.issue.tag};
  assign o_col_pair = col_out_r.pair;
  assign o_rd_issue = col_out_r.issue;
  assign o_rd_issue_valid = rd_hs;
  assign o_reread_ready = col_hs && col_out_r.issue.reread;
  assign o_reread_issued = o_reread_ready;
  assign win_pop = (col_load && (col_src == SRC_HEAD)) || ((maint_r == MAINT_PAUSE) && pause_last);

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
      .i_inc_index    (win_r[0].hold_index),
      .i_dec          (i_release_valid),
      .i_dec_index    (hold_hash(i_release_addr.bank, i_release_addr.row, i_release_addr.col)),
      .i_head_index   (win_r[0].hold_index),
      .i_partner_index(win_r[1].hold_index),
      .o_head_busy    (head_held),
      .o_partner_busy (partner_held)
  );

  // ---------------------------------------------------------------------------
  // Run state
  // ---------------------------------------------------------------------------

  logic quiet_done;
  logic lanes_empty;
  logic end_now;

  assign quiet_done = drained_ok && !i_reread_valid && lanes_idle && (maint_r == MAINT_IDLE);
  assign lanes_empty = !row_out_valid_r && !col_out_valid_r;

  // Close after the end marker, after an abort once the window is dropped, or
  // after a comparator stop once the presented commands are accepted
  assign close_begin = active && !i_isolate && !isolated_r &&
                       ((stop_r || i_stop) ? lanes_empty :
                        (quiet_done && (abort_r ? !head_valid :
                                                  (head_valid && (head_op.kind == OPK_END)))));

  assign close_prea = closing_r && !i_isolate && !isolated_r && any_open && lanes_empty && all_pre_ok_next &&
                      rfc_ok_next;
  assign close_done = closing_r && !i_isolate && !isolated_r && !any_open && lanes_empty && all_act_ok_next &&
                      rfc_ok_next;
  assign end_now = !(abort_r || i_abort || stop_r || i_stop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_r <= 1'b0;
      ended_r   <= 1'b0;
      aborted_r <= 1'b0;
      abort_r   <= 1'b0;
      stop_r    <= 1'b0;
      closing_r <= 1'b0;
      isolated_r <= 1'b0;
    end else if (i_start) begin
      running_r <= 1'b1;
      ended_r   <= 1'b0;
      aborted_r <= 1'b0;
      abort_r   <= 1'b0;
      stop_r    <= 1'b0;
      closing_r <= 1'b0;
      isolated_r <= 1'b0;
    end else begin
      if (i_stop || i_isolate) begin
        stop_r <= 1'b1;
      end
      if (i_isolate) begin
        isolated_r <= 1'b1;
      end
      if (i_abort && running_r && !ended_r && !aborted_r) begin
        abort_r <= 1'b1;
      end
      if (close_begin) begin
        closing_r <= 1'b1;
      end
      if (close_done) begin
        closing_r <= 1'b0;
        ended_r   <= end_now;
        aborted_r <= !end_now;
      end
    end
  end

  assign o_ended   = ended_r && rst_n;
  assign o_aborted = aborted_r && rst_n;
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
  ) && ((o_col_cmd != COL_WR) || $stable(
      o_col_wdata
  ))));
  a_pause_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) pausing |-> !o_row_valid && !o_col_valid);
  a_tag_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rd_hs |-> (o_col_tag[TAG_W-1:0] == shadow_tag_r));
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
