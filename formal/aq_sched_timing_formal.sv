// Scheduler bank timing harness

module aq_sched_timing_formal
  import aq_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic        [T_SHORT_W-1:0] i_t_rcd,
    input logic        [T_SHORT_W-1:0] i_t_rp,
    input logic        [T_SHORT_W-1:0] i_t_ras,
    input logic        [T_SHORT_W-1:0] i_t_wr,
    input logic        [  T_RFC_W-1:0] i_t_rfc,
    input logic        [ T_REFI_W-1:0] i_t_refi,
    input logic        [ REREAD_W-1:0] i_reread_count,
    input logic                        i_start,
    input logic                        i_abort,
    input logic                        i_isolate,
    input logic                        i_op_valid,
    input chan_op_t                    i_op,
    input logic                        i_rd_room,
    input logic                        i_reread_valid,
    input reread_req_t                 i_reread,
    input logic                        i_release_valid,
    input word_addr_t                  i_release_addr,
    input logic                        i_drained,
    input logic                        i_stop,
    input logic                        i_row_ready,
    input logic                        i_col_ready
);

  localparam int unsigned AGE_W = T_SHORT_W + 1;

  cfg_t cfg;
  logic op_ready;
  logic rd_issue_valid;
  rd_issue_t rd_issue;
  logic reread_ready;
  logic row_valid;
  row_cmd_e row_cmd;
  logic [BANK_W-1:0] row_bank;
  logic [ROW_W-1:0] row_addr;
  logic col_valid;
  col_cmd_e col_cmd;
  logic [BANK_W-1:0] col_bank;
  logic [COL_W-1:0] col_addr;
  logic [DATA_W-1:0] col_wdata;
  logic [ECC_K-1:0] col_wcheck;
  logic col_bypass;
  logic [PORT_TAG_W-1:0] col_tag;
  logic col_pair;
  logic ended;
  logic aborted;
  logic blocked;
  logic pausing;
  logic broken_pair;
  logic reread_issued;

  logic reset_seen_r = 1'b0;
  logic checking;
  timing_t timing_r;
  logic [REREAD_W-1:0] reread_count_r;
  logic cfg_stable;
  logic cfg_may_change;
  logic [AGE_W-1:0] since_any_r;
  logic first_pending_r;
  logic [AGE_W-1:0] start_need;
  logic gap_met;
  logic reread_held_r;
  reread_req_t reread_r;
  logic reread_kept;
  logic row_hs;
  logic col_hs;
  logic act_hs;
  logic pre_hs;
  logic prea_hs;
  logic [AGE_W-1:0] t_rcd_min;
  logic [AGE_W-1:0] t_rp_min;
  logic [BANKS-1:0][AGE_W-1:0] since_act_r;
  logic [BANKS-1:0][AGE_W-1:0] since_pre_r;
  logic [BANKS-1:0][AGE_W-1:0] since_wr_r;
  logic [AGE_W-1:0] t_ras_min;
  logic [AGE_W-1:0] t_wr_min;
  logic wr_hs;
  logic close_met;
  logic rcd_met;
  logic rp_met;

  always_comb begin
    cfg = '0;
    cfg.timing.t_rcd = i_t_rcd;
    cfg.timing.t_rp = i_t_rp;
    cfg.timing.t_ras = i_t_ras;
    cfg.timing.t_wr = i_t_wr;
    cfg.timing.t_rfc = i_t_rfc;
    cfg.timing.t_refi = i_t_refi;
    cfg.reread = i_reread_count;
  end

  aq_sched u_sched (
      .clk             (clk),
      .rst_n           (rst_n),
      .i_cfg           (cfg),
      .i_start         (i_start),
      .i_tag_gen       ('0),
      .i_abort         (i_abort),
      .i_isolate       (i_isolate),
      .i_op_valid      (i_op_valid),
      .o_op_ready      (op_ready),
      .i_op            (i_op),
      .o_rd_issue_valid(rd_issue_valid),
      .o_rd_issue      (rd_issue),
      .i_rd_room       (i_rd_room),
      .i_reread_valid  (i_reread_valid),
      .o_reread_ready  (reread_ready),
      .i_reread        (i_reread),
      .i_release_valid (i_release_valid),
      .i_release_addr  (i_release_addr),
      .i_drained       (i_drained),
      .i_stop          (i_stop),
      .o_row_valid     (row_valid),
      .i_row_ready     (i_row_ready),
      .o_row_cmd       (row_cmd),
      .o_row_bank      (row_bank),
      .o_row_addr      (row_addr),
      .o_col_valid     (col_valid),
      .i_col_ready     (i_col_ready),
      .o_col_cmd       (col_cmd),
      .o_col_bank      (col_bank),
      .o_col_addr      (col_addr),
      .o_col_wdata     (col_wdata),
      .o_col_wcheck    (col_wcheck),
      .o_col_bypass    (col_bypass),
      .o_col_tag       (col_tag),
      .o_col_pair      (col_pair),
      .o_ended         (ended),
      .o_aborted       (aborted),
      .o_blocked       (blocked),
      .o_pausing       (pausing),
      .o_broken_pair   (broken_pair),
      .o_reread_issued (reread_issued)
  );

  assign checking = reset_seen_r && rst_n;

  // Start from reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen_r <= 1'b1;
    end
  end

  // Hold the configuration, which is locked while the engine runs. It can
  // change at a start, when nothing is presented.
  always_ff @(posedge clk) begin
    timing_r       <= cfg.timing;
    reread_count_r <= i_reread_count;
  end

  assign cfg_stable = (cfg.timing == timing_r) && (i_reread_count == reread_count_r);
  assign cfg_may_change = i_start && !row_valid && !col_valid;

  // Keep a re-read request until the scheduler takes it
  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      reread_held_r <= 1'b0;
    end else begin
      reread_held_r <= i_reread_valid && !reread_ready;
    end
    reread_r <= i_reread;
  end

  assign reread_kept = !reread_held_r || (i_reread_valid && (i_reread == reread_r));

  // Clock each bank from its last ACT, PRE and WR handshakes, across starts
  assign row_hs = row_valid && i_row_ready;
  assign col_hs = col_valid && i_col_ready;
  assign act_hs = row_hs && (row_cmd == ROW_ACT);
  assign pre_hs = row_hs && (row_cmd == ROW_PRE);
  assign prea_hs = row_hs && (row_cmd == ROW_PREA);
  assign wr_hs = col_hs && (col_cmd == COL_WR);

  always_ff @(posedge clk) begin
    if (!reset_seen_r) begin
      since_act_r <= '1;
      since_pre_r <= '1;
      since_wr_r  <= '1;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (act_hs && (row_bank == BANK_W'(b))) begin
          since_act_r[b] <= AGE_W'(1);
        end else if (since_act_r[b] != '1) begin
          since_act_r[b] <= since_act_r[b] + 1'b1;
        end
        if (prea_hs || (pre_hs && (row_bank == BANK_W'(b)))) begin
          since_pre_r[b] <= AGE_W'(1);
        end else if (since_pre_r[b] != '1) begin
          since_pre_r[b] <= since_pre_r[b] + 1'b1;
        end
        if (wr_hs && (col_bank == BANK_W'(b))) begin
          since_wr_r[b] <= AGE_W'(1);
        end else if (since_wr_r[b] != '1) begin
          since_wr_r[b] <= since_wr_r[b] + 1'b1;
        end
      end
    end
  end

  // A programmed 0 counts as 1
  assign t_rcd_min = (i_t_rcd == '0) ? AGE_W'(1) : AGE_W'(i_t_rcd);
  assign t_rp_min = (i_t_rp == '0) ? AGE_W'(1) : AGE_W'(i_t_rp);
  assign t_ras_min = (i_t_ras == '0) ? AGE_W'(1) : AGE_W'(i_t_ras);
  assign t_wr_min = (i_t_wr == '0) ? AGE_W'(1) : AGE_W'(i_t_wr);

  // Clock the last handshake of either lane, cleared by reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_any_r     <= '0;
      first_pending_r <= 1'b0;
    end else begin
      if (row_hs || col_hs) begin
        since_any_r <= AGE_W'(1);
      end else if (since_any_r != '1) begin
        since_any_r <= since_any_r + 1'b1;
      end
      if (i_start) begin
        first_pending_r <= 1'b1;
      end else if (row_hs || col_hs) begin
        first_pending_r <= 1'b0;
      end
    end
  end

  always_comb begin
    start_need = AGE_W'(1);
    if (AGE_W'(i_t_rcd) > start_need) start_need = AGE_W'(i_t_rcd);
    if (AGE_W'(i_t_rp) > start_need) start_need = AGE_W'(i_t_rp);
    if (AGE_W'(i_t_ras) > start_need) start_need = AGE_W'(i_t_ras);
    if (AGE_W'(i_t_wr) > start_need) start_need = AGE_W'(i_t_wr);
    if (AGE_W'(i_t_rfc) > start_need) start_need = AGE_W'(i_t_rfc);
  end

  assign gap_met = !(first_pending_r && (row_hs || col_hs)) || (since_any_r >= start_need);

  assign rcd_met = since_act_r[col_bank] >= t_rcd_min;
  assign rp_met = since_pre_r[row_bank] >= t_rp_min;

  // Check tRAS and tWR of the closed bank, or of every bank for a PREA
  always_comb begin
    close_met = 1'b1;
    for (int b = 0; b < BANKS; b++) begin
      if ((prea_hs || (pre_hs && (row_bank == BANK_W'(b))))
          && ((since_act_r[b] < t_ras_min) || (since_wr_r[b] < t_wr_min))) begin
        close_met = 1'b0;
      end
    end
  end

`ifdef FORMAL
  m_reset_first :
  assume property (@(posedge clk) reset_seen_r || !rst_n);
  m_cfg_stable :
  assume property (@(posedge clk) !checking || cfg_stable || cfg_may_change);
  m_reread_kept :
  assume property (@(posedge clk) !checking || reread_kept);

  // Keep timing values, pauses, refresh and addresses small, so that every
  // case fits in the depth
  m_small_timing :
  assume property (@(posedge clk) (i_t_rcd <= 4) && (i_t_rp <= 4) && (i_t_ras <= 4)
                   && (i_t_wr <= 4) && (i_t_rfc <= 4) && (i_t_refi <= 24));
  m_small_ops :
  assume property (@(posedge clk) (i_op.row[ROW_W-1:1] == '0) && (i_op.data[CW_W-1:2] == '0)
                   && (i_reread.row[ROW_W-1:1] == '0));

  // No column command within tRCD of its ACT, no ACT within tRP of its PRE
  a_rcd :
  assert property (@(posedge clk) !checking || !col_hs || rcd_met);
  a_rp :
  assert property (@(posedge clk) !checking || !act_hs || rp_met);

  // No PRE or PREA within tRAS of an ACT or tWR of a WR
  a_ras_wr :
  assert property (@(posedge clk) !checking || close_met);

  // The first command of a test waits for the start gap
  a_start_gap :
  assert property (@(posedge clk) !checking || gap_met);
`else
  a_rcd :
  assert property (@(posedge clk) disable iff (!rst_n) col_hs |-> rcd_met);
  a_rp :
  assert property (@(posedge clk) disable iff (!rst_n) act_hs |-> rp_met);
  a_ras_wr :
  assert property (@(posedge clk) disable iff (!rst_n) (pre_hs || prea_hs) |-> close_met);
  a_start_gap :
  assert property (@(posedge clk) disable iff (!rst_n) gap_met);
`endif

endmodule
