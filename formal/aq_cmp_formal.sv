// Comparator release and record harness

module aq_cmp_formal
  import aq_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic       [      LAT_W-1:0] i_rd_latency,
    input logic       [  TIMEOUT_W-1:0] i_rd_timeout,
    input logic       [   REREAD_W-1:0] i_reread,
    input logic                         i_ecc_on,
    input logic                         i_start,
    input logic                         i_rd_issue_valid,
    input rd_issue_t                    i_rd_issue,
    input logic       [ANA_LEVEL_W-1:0] i_ana_level,
    input logic                         i_rd_valid,
    input logic       [     DATA_W-1:0] i_rd_data,
    input logic       [      PAR_W-1:0] i_rd_par,
    input logic       [ PORT_TAG_W-1:0] i_rd_tag,
    input logic       [      ECC_K-1:0] i_rd_check,
    input sev_e                         i_rd_sev,
    input logic                         i_rd_cpar,
    input word_addr_t                   i_watch
);

  localparam int unsigned COUNT_W = 16;

  cfg_t cfg;
  logic rd_room;
  logic reread_valid;
  reread_req_t reread;
  logic release_valid;
  word_addr_t release_addr;
  logic drained;
  logic fail_valid;
  fail_rec_t fail;
  chan_evt_t evt;
  logic syn_valid;
  syn_evt_t syn;
  logic stop;
  ch_err_e err;

  logic reset_seen_r = 1'b0;
  logic checking;
  logic [LAT_W-1:0] rd_latency_r;
  logic [TIMEOUT_W-1:0] rd_timeout_r;
  logic [REREAD_W-1:0] reread_r;
  logic ecc_on_r;
  word_addr_t watch_r;
  logic inputs_stable;
  logic reread_issue;
  logic reread_ready;
  logic reread_follows;
  word_addr_t issue_addr;
  word_addr_t fail_addr;
  word_addr_t syn_addr;
  logic issue_original;
  logic issue_watched;
  logic compare_watched;
  logic release_watched;
  logic record_watched;
  logic syn_watched;
  logic compare_stage;
  logic compare_stage_r;
  logic [COUNT_W-1:0] originals_r;
  logic [COUNT_W-1:0] releases_r;
  logic [COUNT_W-1:0] returns_r;
  logic [COUNT_W-1:0] records_r;
  logic [COUNT_W-1:0] watched_originals_r;
  logic [COUNT_W-1:0] watched_compares_r;
  logic [COUNT_W-1:0] watched_releases_r;
  logic [COUNT_W-1:0] watched_records_r;
  logic [COUNT_W-1:0] watched_syns_r;
  logic return_r;
  logic spurious_r;
  logic spurious_event_r;

  always_comb begin
    cfg = '0;
    cfg.rd_latency = i_rd_latency;
    cfg.rd_timeout = i_rd_timeout;
    cfg.reread = i_reread;
    cfg.ecc_on = i_ecc_on;
  end

  aq_cmp u_cmp (
      .clk             (clk),
      .rst_n           (rst_n),
      .i_cfg           (cfg),
      .i_start         (i_start),
      .i_isolate       (1'b0),
      .i_rd_issue_valid(i_rd_issue_valid),
      .i_rd_issue      (i_rd_issue),
      .o_rd_room       (rd_room),
      .i_ana_level     (i_ana_level),
      .i_rd_valid      (i_rd_valid),
      .i_rd_data       (i_rd_data),
      .i_rd_par        (i_rd_par),
      .i_rd_tag        (i_rd_tag),
      .i_rd_check      (i_rd_check),
      .i_rd_sev        (i_rd_sev),
      .i_rd_cpar       (i_rd_cpar),
      .o_reread_valid  (reread_valid),
      .i_reread_ready  (reread_ready),
      .o_reread        (reread),
      .o_release_valid (release_valid),
      .o_release_addr  (release_addr),
      .o_drained       (drained),
      .o_settled       (),
      .o_fail_valid    (fail_valid),
      .o_fail          (fail),
      .o_evt           (evt),
      .o_syn_valid     (syn_valid),
      .o_syn           (syn),
      .o_stop          (stop),
      .o_err           (err),
      .o_discard       ()
  );

  assign checking = reset_seen_r && rst_n;

  // Start from reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen_r <= 1'b1;
    end
  end

  // Hold the configuration and the watched word
  always_ff @(posedge clk) begin
    rd_latency_r <= i_rd_latency;
    rd_timeout_r <= i_rd_timeout;
    reread_r     <= i_reread;
    ecc_on_r     <= i_ecc_on;
    watch_r      <= i_watch;
  end

  assign inputs_stable = (i_rd_latency == rd_latency_r) && (i_rd_timeout == rd_timeout_r)
      && (i_reread == reread_r) && (i_ecc_on == ecc_on_r) && (i_watch == watch_r);

  // Take a re-read request at its RD handshake, as the scheduler does
  assign reread_issue = i_rd_issue_valid && i_rd_issue.reread;
  assign reread_ready = reread_issue;
  assign reread_follows = !reread_issue || (reread_valid && i_rd_issue.compare
      && !i_rd_issue.reread_ok && (i_rd_issue.bank == reread.bank)
      && (i_rd_issue.row == reread.row) && (i_rd_issue.col == reread.col));

  // Classify the port events
  assign issue_addr = '{bank: i_rd_issue.bank, row: i_rd_issue.row, col: i_rd_issue.col};
  assign fail_addr = '{bank: fail.bank, row: fail.row, col: fail.col};
  assign syn_addr = '{bank: syn.bank, row: syn.row, col: syn.col};
  assign issue_original = i_rd_issue_valid && !i_rd_issue.reread;
  assign issue_watched = issue_original && (issue_addr == i_watch);
  assign compare_watched = issue_watched && i_rd_issue.compare;
  assign release_watched = release_valid && (release_addr == i_watch);
  assign record_watched = fail_valid && (fail_addr == i_watch);
  assign syn_watched = syn_valid && (syn_addr == i_watch);

  // Mark a compared original read in the compare stage, which holds each return for one cycle
  assign compare_stage = u_cmp.s2_valid_r && !u_cmp.s2_entry_r.reread && u_cmp.s2_entry_r.compare;

  always_ff @(posedge clk) begin
    compare_stage_r <= compare_stage;
  end

  // Follow each return that is neither accepted nor a tag error to its spurious event, which a
  // start in between must not drop
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      return_r <= 1'b0;
      spurious_r <= 1'b0;
      spurious_event_r <= 1'b0;
    end else begin
      return_r <= i_rd_valid;
      spurious_r <= return_r && !u_cmp.accept && !u_cmp.u_head.tag_err;
      spurious_event_r <= spurious_r;
    end
  end

  // Count reads, returns, releases and records since the start
  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      originals_r         <= '0;
      releases_r          <= '0;
      returns_r           <= '0;
      records_r           <= '0;
      watched_originals_r <= '0;
      watched_compares_r  <= '0;
      watched_releases_r  <= '0;
      watched_records_r   <= '0;
      watched_syns_r      <= '0;
    end else begin
      originals_r         <= originals_r + COUNT_W'(issue_original);
      releases_r          <= releases_r + COUNT_W'(release_valid);
      returns_r           <= returns_r + COUNT_W'(i_rd_valid);
      records_r           <= records_r + COUNT_W'(fail_valid);
      watched_originals_r <= watched_originals_r + COUNT_W'(issue_watched);
      watched_compares_r  <= watched_compares_r + COUNT_W'(compare_watched);
      watched_releases_r  <= watched_releases_r + COUNT_W'(release_watched);
      watched_records_r   <= watched_records_r + COUNT_W'(record_watched);
      watched_syns_r      <= watched_syns_r + COUNT_W'(syn_watched);
    end
  end

`ifdef FORMAL
  m_reset_first :
  assume property (@(posedge clk) reset_seen_r || !rst_n);
  m_inputs_stable :
  assume property (@(posedge clk) !checking || inputs_stable);
  m_reread_follows :
  assume property (@(posedge clk) !checking || reread_follows);

  // Narrow the data, pattern and pc, which only ride along, to keep the solver fast
  m_narrow :
  assume property (@(posedge clk) (i_rd_issue.expected[CW_W-1:DATA_W+1] == '0)
                   && (i_rd_issue.expected[DATA_W-1:2] == '0) && (i_rd_data[DATA_W-1:2] == '0)
                   && (i_rd_check[ECC_K-1:1] == '0) && (i_rd_issue.pattern == '0)
                   && (i_rd_issue.pc == '0) && (i_rd_issue.bank[BANK_W-1:1] == '0)
                   && (i_rd_issue.row == '0) && (i_rd_issue.col[COL_W-1:1] == '0)
                   && (i_ana_level == '0) && (i_rd_timeout >= 12'd16));

  // Releases never outrun the original reads, per word and in total
  a_release_bound :
  assert property (@(posedge clk) !checking || (releases_r + COUNT_W'(release_valid)
                   <= originals_r));
  a_release_word :
  assert property (@(posedge clk) !checking || (watched_releases_r + COUNT_W'(release_watched)
                   <= watched_originals_r));

  // A record needs a compared read of its word and a return
  a_record_word :
  assert property (@(posedge clk) !checking || (watched_records_r + COUNT_W'(record_watched)
                   <= watched_compares_r));
  a_record_return :
  assert property (@(posedge clk) !checking || (records_r + COUNT_W'(fail_valid) <= returns_r));

  // A syndrome event follows the compare of an original read, once per read, with ECC on only
  a_syn_compared :
  assert property (@(posedge clk) !checking || !syn_valid || (i_ecc_on && compare_stage_r
                   && (!syn_watched || (watched_syns_r < watched_compares_r))));

  // Each such return gives one spurious event three cycles later, starts included
  a_spurious_each_return :
  assert property (@(posedge clk) !checking || (evt.spurious == spurious_event_r));
`else
  a_release_bound :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> (releases_r < originals_r));
  a_release_word :
  assert property (@(posedge clk) disable iff (!rst_n)
                   release_watched |-> (watched_releases_r < watched_originals_r));
  a_record_word :
  assert property (@(posedge clk) disable iff (!rst_n)
                   record_watched |-> (watched_records_r < watched_compares_r));
  a_record_return :
  assert property (@(posedge clk) disable iff (!rst_n) fail_valid |-> (records_r < returns_r));
  a_syn_compared :
  assert property (@(posedge clk) disable iff (!rst_n) syn_valid |-> (i_ecc_on && compare_stage_r
                   && (!syn_watched || (watched_syns_r < watched_compares_r))));
  a_spurious_each_return :
  assert property (@(posedge clk) disable iff (!rst_n) evt.spurious == spurious_event_r);
`endif

endmodule
