// Channel engine

module aq_chan
  import aq_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  cfg_t                           i_cfg,
    input  logic                           i_enabled,
    input  logic          [   BOUND_W-1:0] i_bound,
    input  logic                           i_start,
    input  logic                           i_abort,
    input  logic                           i_isolate,
    input  logic                           i_adv_en,
    // Program fetch
    output logic                           o_fetch_req,
    output logic          [      PC_W-1:0] o_fetch_pc,
    input  logic                           i_fetch_gnt,
    input  logic                           i_fetch_valid,
    input  logic          [    INSN_W-1:0] i_fetch_insn,
    // Array port
    output logic                           o_row_valid,
    input  logic                           i_row_ready,
    output row_cmd_e                       o_row_cmd,
    output logic          [    BANK_W-1:0] o_row_bank,
    output logic          [     ROW_W-1:0] o_row_addr,
    output logic                           o_col_valid,
    input  logic                           i_col_ready,
    output logic                           o_col_write,
    output logic          [    BANK_W-1:0] o_col_bank,
    output logic          [     COL_W-1:0] o_col_addr,
    output logic          [    DATA_W-1:0] o_col_wdata,
    output logic          [     ECC_K-1:0] o_col_wcheck,
    output logic                           o_col_bypass,
    output logic          [PORT_TAG_W-1:0] o_col_tag,
    output logic                           o_col_pair,
    input  logic                           i_rd_valid,
    input  logic          [    DATA_W-1:0] i_rd_data,
    input  logic          [     PAR_W-1:0] i_rd_par,
    input  logic          [PORT_TAG_W-1:0] i_rd_tag,
    input  logic          [     ECC_K-1:0] i_rd_check,
    input  sev_e                           i_rd_sev,
    input  logic                           i_rd_cpar,
    // Status to the dispatcher
    output ch_state_e                      o_state,
    output logic                           o_room,
    output logic                           o_blocked,
    output logic                           o_pausing,
    output logic          [     POP_W-1:0] o_pop,
    // Analysis and repair
    input  bank_used_t    [     BANKS-1:0] i_seed,
    input  logic          [    BANK_W-1:0] i_alloc_bank,
    output bank_alloc_t                    o_alloc,
    output bank_verdict_t [     BANKS-1:0] o_verdict,
    output logic                           o_ana_done,
    // Register windows
    input  rbus_req_t                      i_ch_rbus,
    output rbus_rsp_t                      o_ch_rbus,
    input  rbus_req_t                      i_ana_rbus,
    output rbus_rsp_t                      o_ana_rbus
);

  // Lockstep room: the advance enable takes up to this many operations to
  // stop reaching the FIFO, so room is reported only with that much slack.
  localparam int unsigned ROOM_SLACK = 6;

  cfg_t cfg_r;
  logic enabled_r;
  ch_state_e state_r;
  ch_state_e state_nxt;
  ch_state_e state_out_r;
  logic room_r;
  logic blocked;
  logic pausing;
  logic ana_done;
  logic ana_done_r;
  logic [POP_W-1:0] pop_r;
  ch_err_e err_r;
  ch_err_e err_nxt;
  ch_err_e pend_err_r;
  ch_err_e pend_err_nxt;
  logic abort_r;
  logic bound_r;
  logic final_pend_r;
  logic [GEN_W-1:0] tag_gen_r;
  logic finalize;
  logic running;
  logic isolated;

  // Sequencer to address generator and data generator
  logic seq_sweep_valid;
  logic agen_sweep_ready;
  sweep_t seq_sweep;
  logic agen_tok_valid;
  logic seq_tok_ready;
  addr_tok_t agen_tok;
  logic seq_agen_flush;
  logic seq_op_valid;
  logic dgen_op_ready;
  gen_op_t seq_op;
  logic seq_running;
  logic seq_ended;
  logic seq_bound_err;
  logic [BOUND_W-1:0] seq_steps;

  // Data generator to operation FIFO
  logic dgen_op_valid;
  logic fifo_in_ready;
  chan_op_t dgen_op;
  logic fifo_out_valid;
  logic sched_op_ready;
  chan_op_t fifo_op;
  logic [OP_FIFO_W-1:0] fifo_level;
  logic [OP_FIFO_W-1:0] fifo_level_nxt;
  logic pipe_flush;

  // Scheduler and comparator
  logic sched_rd_issue_valid;
  rd_issue_t sched_rd_issue;
  logic cmp_rd_room;
  logic cmp_reread_valid;
  logic sched_reread_ready;
  reread_req_t cmp_reread;
  logic cmp_release_valid;
  word_addr_t cmp_release_addr;
  logic cmp_drained;
  logic cmp_settled;
  logic cmp_stop;
  ch_err_e cmp_err;
  logic [DISCARD_W-1:0] cmp_discard;
  col_cmd_e sched_col_cmd;
  logic sched_ended;
  logic sched_aborted;
  logic sched_broken_pair;
  logic sched_reread_issued;

  // Results
  logic cmp_fail_valid;
  fail_rec_t cmp_fail;
  chan_evt_t cmp_evt;
  chan_evt_t log_evt;
  logic cmp_syn_valid;
  syn_evt_t cmp_syn;
  logic [ANA_LEVEL_W-1:0] ana_level;

  // The configuration is static from START until the engine is idle again,
  // so each channel takes it through a register stage of its own.
  always_ff @(posedge clk) begin
    cfg_r     <= i_cfg;
    enabled_r <= i_enabled;
  end

  assign running  = (state_r == CH_RUNNING);

  assign isolated = i_isolate || (state_r == CH_HUNG);

  // Hold abort until the channel leaves the running state
  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      abort_r <= 1'b0;
    end else if (i_abort && running) begin
      abort_r <= 1'b1;
    end
  end

  // A bound error drains and closes the test like an abort
  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      bound_r <= 1'b0;
    end else if (seq_bound_err && running) begin
      bound_r <= 1'b1;
    end
  end

  // Keep the first error while the scheduler closes the test
  always_comb begin
    pend_err_nxt = pend_err_r;
    if (running && (pend_err_r == CERR_NONE)) begin
      if (cmp_stop) begin
        pend_err_nxt = cmp_err;
      end else if (seq_bound_err) begin
        pend_err_nxt = CERR_BOUND;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      pend_err_r <= CERR_NONE;
    end else begin
      pend_err_r <= pend_err_nxt;
    end
  end

  // Leave the running state once the scheduler has closed the test, or at isolation
  always_comb begin
    state_nxt = state_r;
    err_nxt   = err_r;
    if (i_start) begin
      state_nxt = CH_RUNNING;
      err_nxt   = CERR_NONE;
    end else if (running) begin
      if (i_isolate) begin
        state_nxt = CH_HUNG;
        err_nxt   = (pend_err_nxt == CERR_NONE) ? CERR_HANG : pend_err_nxt;
      end else if ((sched_aborted || sched_ended) && (pend_err_nxt != CERR_NONE)) begin
        state_nxt = CH_ERROR;
        err_nxt   = pend_err_nxt;
      end else if (sched_aborted) begin
        state_nxt = CH_ABORTED;
      end else if (sched_ended) begin
        state_nxt = CH_DONE;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r <= CH_IDLE;
      err_r   <= CERR_NONE;
    end else begin
      state_r <= state_nxt;
      err_r   <= err_nxt;
    end
  end

  // Finalize the analyzer once the comparator has nothing more to report
  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      final_pend_r <= 1'b0;
    end else if (running && (state_nxt != CH_RUNNING)) begin
      final_pend_r <= 1'b1;
    end else if (finalize) begin
      final_pend_r <= 1'b0;
    end
  end

  assign finalize = final_pend_r && cmp_settled && !i_start;

  // Show a channel outside the enable mask as disabled once it is stopped
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_out_r <= CH_IDLE;
    end else begin
      state_out_r <= (!enabled_r && (state_nxt != CH_RUNNING)) ? CH_DISABLED : state_nxt;
    end
  end

  assign o_state = state_out_r;

  // Count the starts for the tag generation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_gen_r <= '0;
    end else if (i_start) begin
      tag_gen_r <= tag_gen_r + 1'b1;
    end
  end

  // Flush the generators and the FIFO once the channel has stopped
  assign pipe_flush = i_start || (state_r != CH_RUNNING);

  aq_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .i_cfg(cfg_r),
      .i_start(i_start),
      .i_abort(abort_r || seq_bound_err || cmp_stop || i_isolate),
      .i_bound(i_bound),
      .i_adv_en(i_adv_en),
      .o_fetch_req(o_fetch_req),
      .o_fetch_pc(o_fetch_pc),
      .i_fetch_gnt(i_fetch_gnt),
      .i_fetch_valid(i_fetch_valid),
      .i_fetch_insn(i_fetch_insn),
      .o_sweep_valid(seq_sweep_valid),
      .i_sweep_ready(agen_sweep_ready),
      .o_sweep(seq_sweep),
      .i_tok_valid(agen_tok_valid),
      .o_tok_ready(seq_tok_ready),
      .i_tok(agen_tok),
      .o_agen_flush(seq_agen_flush),
      .o_op_valid(seq_op_valid),
      .i_op_ready(dgen_op_ready),
      .o_op(seq_op),
      .i_reread_issued(sched_reread_issued),
      .o_running(seq_running),
      .o_ended(seq_ended),
      .o_bound_err(seq_bound_err),
      .o_steps(seq_steps)
  );

  aq_agen u_agen (
      .clk(clk),
      .rst_n(rst_n),
      .i_cfg(cfg_r),
      .i_flush(seq_agen_flush || i_start),
      .i_sweep_valid(seq_sweep_valid),
      .o_sweep_ready(agen_sweep_ready),
      .i_sweep(seq_sweep),
      .o_tok_valid(agen_tok_valid),
      .i_tok_ready(seq_tok_ready),
      .o_tok(agen_tok)
  );

  aq_dgen u_dgen (
      .clk(clk),
      .rst_n(rst_n),
      .i_cfg(cfg_r),
      .i_flush(pipe_flush),
      .i_op_valid(seq_op_valid),
      .o_op_ready(dgen_op_ready),
      .i_op(seq_op),
      .o_op_valid(dgen_op_valid),
      .i_op_ready(fifo_in_ready),
      .o_op(dgen_op)
  );

  aq_cmp_fifo #(
      .WIDTH  ($bits(chan_op_t)),
      .DEPTH  (OP_FIFO_DEPTH),
      .MACRO  ("fakeregfile_64x64"),
      .LEVEL_W(OP_FIFO_W)
  ) u_op_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .i_flush(pipe_flush),
      .i_valid(dgen_op_valid),
      .o_ready(fifo_in_ready),
      .i_data(dgen_op),
      .o_valid(fifo_out_valid),
      .i_ready(sched_op_ready),
      .o_data(fifo_op),
      .o_level(fifo_level)
  );

  // Register room from the level the FIFO will have in the next cycle
  assign fifo_level_nxt = fifo_level + OP_FIFO_W'(dgen_op_valid && fifo_in_ready) -
                          OP_FIFO_W'(fifo_out_valid && sched_op_ready);

  always_ff @(posedge clk) begin
    if (!rst_n || pipe_flush) begin
      room_r <= 1'b1;
    end else begin
      room_r <= (fifo_level_nxt <= OP_FIFO_W'(OP_FIFO_DEPTH - ROOM_SLACK));
    end
  end

  assign o_room = room_r;

  aq_sched u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .i_cfg(cfg_r),
      .i_start(i_start),
      .i_tag_gen(tag_gen_r),
      .i_abort(abort_r || bound_r),
      .i_isolate(isolated),
      .i_op_valid(fifo_out_valid && running),
      .o_op_ready(sched_op_ready),
      .i_op(fifo_op),
      .o_rd_issue_valid(sched_rd_issue_valid),
      .o_rd_issue(sched_rd_issue),
      .i_rd_room(cmp_rd_room),
      .i_reread_valid(cmp_reread_valid),
      .o_reread_ready(sched_reread_ready),
      .i_reread(cmp_reread),
      .i_release_valid(cmp_release_valid),
      .i_release_addr(cmp_release_addr),
      .i_drained(cmp_drained),
      .i_stop(cmp_stop),
      .o_row_valid(o_row_valid),
      .i_row_ready(i_row_ready),
      .o_row_cmd(o_row_cmd),
      .o_row_bank(o_row_bank),
      .o_row_addr(o_row_addr),
      .o_col_valid(o_col_valid),
      .i_col_ready(i_col_ready),
      .o_col_cmd(sched_col_cmd),
      .o_col_bank(o_col_bank),
      .o_col_addr(o_col_addr),
      .o_col_wdata(o_col_wdata),
      .o_col_wcheck(o_col_wcheck),
      .o_col_bypass(o_col_bypass),
      .o_col_tag(o_col_tag),
      .o_col_pair(o_col_pair),
      .o_ended(sched_ended),
      .o_aborted(sched_aborted),
      .o_blocked(blocked),
      .o_pausing(pausing),
      .o_broken_pair(sched_broken_pair),
      .o_reread_issued(sched_reread_issued)
  );

  assign o_col_write = (sched_col_cmd == COL_WR);

  aq_cmp u_cmp (
      .clk(clk),
      .rst_n(rst_n),
      .i_cfg(cfg_r),
      .i_start(i_start),
      .i_isolate(isolated),
      .i_rd_issue_valid(sched_rd_issue_valid),
      .i_rd_issue(sched_rd_issue),
      .o_rd_room(cmp_rd_room),
      .i_ana_level(ana_level),
      .i_rd_valid(i_rd_valid),
      .i_rd_data(i_rd_data),
      .i_rd_par(i_rd_par),
      .i_rd_tag(i_rd_tag),
      .i_rd_check(i_rd_check),
      .i_rd_sev(i_rd_sev),
      .i_rd_cpar(i_rd_cpar),
      .o_reread_valid(cmp_reread_valid),
      .i_reread_ready(sched_reread_ready),
      .o_reread(cmp_reread),
      .o_release_valid(cmp_release_valid),
      .o_release_addr(cmp_release_addr),
      .o_drained(cmp_drained),
      .o_settled(cmp_settled),
      .o_fail_valid(cmp_fail_valid),
      .o_fail(cmp_fail),
      .o_evt(cmp_evt),
      .o_syn_valid(cmp_syn_valid),
      .o_syn(cmp_syn),
      .o_stop(cmp_stop),
      .o_err(cmp_err),
      .o_discard(cmp_discard)
  );

  // Merge the scheduler's broken-pair pulse into the event bundle
  always_comb begin
    log_evt = cmp_evt;
    log_evt.broken_pair = sched_broken_pair;
  end

  // Register the status lines to the dispatcher
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pop_r      <= '0;
      ana_done_r <= 1'b0;
    end else begin
      pop_r      <= cmp_fail_valid ? cmp_fail.popcount : '0;
      ana_done_r <= ana_done;
    end
  end

  assign o_pop = pop_r;
  assign o_ana_done = ana_done_r;
  assign o_blocked = blocked;
  assign o_pausing = pausing;

  aq_log u_log (
      .clk(clk),
      .rst_n(rst_n),
      .i_cfg(cfg_r),
      .i_start(i_start),
      .i_fail_valid(cmp_fail_valid),
      .i_fail(cmp_fail),
      .i_evt(log_evt),
      .i_state(o_state),
      .i_err(err_r),
      .i_steps(seq_steps),
      .i_isolated(state_r == CH_HUNG),
      .i_discard(cmp_discard),
      .i_syn_valid(cmp_syn_valid),
      .i_syn(cmp_syn),
      .i_rbus(i_ch_rbus),
      .o_rbus(o_ch_rbus)
  );

  aq_ra u_ra (
      .clk(clk),
      .rst_n(rst_n),
      .i_cfg(cfg_r),
      .i_start(i_start),
      .i_seed(i_seed),
      .i_fail_valid(cmp_fail_valid),
      .i_fail(cmp_fail),
      .o_level(ana_level),
      .i_finalize(finalize),
      .i_complete(state_r == CH_DONE),
      .o_final_done(ana_done),
      .o_verdict(o_verdict),
      .i_alloc_bank(i_alloc_bank),
      .o_alloc(o_alloc),
      .i_rbus(i_ana_rbus),
      .o_rbus(o_ana_rbus)
  );

`ifndef SYNTHESIS
  a_start_only_when_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) i_start |-> !running);
  a_finalize_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) finalize |-> !running);
  a_no_record_after_finalize :
  assert property (@(posedge clk) disable iff (!rst_n || i_start)
                   (finalize || (!final_pend_r && !running && (state_r != CH_IDLE))) |->
                   !cmp_fail_valid);
  a_syn_ecc_only :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_syn_valid |-> cfg_r.ecc_on);
  a_no_syn_after_finalize :
  assert property (@(posedge clk) disable iff (!rst_n || i_start)
                   (finalize || (!final_pend_r && !running && (state_r != CH_IDLE))) |->
                   !cmp_syn_valid);
  a_sched_ends_after_seq :
  assert property (@(posedge clk) disable iff (!rst_n) sched_ended |-> seq_ended);
  a_seq_stopped_when_done :
  assert property (@(posedge clk) disable iff (!rst_n) (state_r == CH_DONE) |-> !seq_running);
  a_no_ops_after_end :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (state_r == CH_DONE) |-> !(o_col_valid && i_col_ready));
`endif

endmodule
