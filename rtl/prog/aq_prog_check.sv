// Program checker

module aq_prog_check
  import aq_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only geometry, scrambles and the re-read count are checked
    input  cfg_t                   i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   i_start,
    output logic                   o_chk_req,
    output logic     [   PC_W-1:0] o_chk_addr,
    input  logic                   i_chk_gnt,
    input  logic                   i_chk_rvalid,
    input  logic     [ INSN_W-1:0] i_chk_rdata,
    output logic                   o_busy,
    output logic                   o_done,
    output chk_err_e               o_err,
    output logic     [   PC_W-1:0] o_err_pc,
    output logic     [BOUND_W-1:0] o_bound
);

  localparam int unsigned LEVELS = LOOP_DEPTH + 1;
  localparam int unsigned DEPTH_W = $clog2(LEVELS);
  localparam int unsigned BRANCHES = 8;
  localparam int unsigned BODY_W = PC_W + 1;
  localparam int unsigned REP_SUM_W = 9;
  localparam logic [PC_W-1:0] LAST_PC = PC_W'(PROG_DEPTH - 1);
  localparam logic [PAT_IDX_W-1:0] PAT_INDEX_LIMIT = PAT_IDX_W'(EULER5_NODES);
  localparam logic [LOOP_CNT_W-1:0] LOOP_COUNT_MAX = LOOP_CNT_W'(LOOP_CNT_MAX);
  localparam logic [PAUSE_W-1:0] PAUSE_MAX = PAUSE_W'(1) << PAUSE_CNT_W;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_GEOM,
    ST_SCAN,
    ST_CALC,
    ST_FINISH
  } state_e;

  state_e state_r;
  state_e state_nxt;

  // Scan position
  logic [PC_W:0] fetch_pc_r;
  logic [PC_W:0] fetch_pc_nxt;
  logic [PC_W-1:0] word_pc_r;
  logic [PC_W-1:0] calc_pc_r;
  logic [PC_W-1:0] calc_pc_nxt;

  // Geometry limits
  logic [ROW_W-1:0] row_over_mask_r;
  logic [COL_W-1:0] col_over_mask_r;
  logic [ROW_W-1:0] row_over_mask;
  logic [COL_W-1:0] col_over_mask;
  logic geom_bad;
  logic scramble_bad;
  logic refresh_bad;
  logic sweep_valid;
  logic sweep_empty;

  // Element being checked
  logic [1:0] ext_left_r;
  logic [1:0] ext_left_nxt;
  logic [1:0] ext_index_r;
  logic [1:0] ext_index_nxt;
  logic [OP_IDX_W-1:0] ops_m1_r;
  logic [OP_IDX_W-1:0] ops_m1_nxt;
  uop_t prev_op_r;
  uop_t prev_op_nxt;
  logic dummy_r;
  logic dummy_nxt;
  logic rows_whole_r;
  logic rows_whole_nxt;
  logic zigzag_odd_r;
  logic zigzag_odd_nxt;
  logic adjoining_r;
  logic adjoining_nxt;
  logic rows_paired_r;
  logic rows_paired_nxt;
  logic conjugate_r;
  logic conjugate_nxt;
  logic rows_conjugate_r;
  logic rows_conjugate_nxt;
  logic zigzag_turn_r;
  logic zigzag_turn_nxt;
  logic region_bad;

  // Direction of the first resistive-open zigzag
  logic zigzag_seen_r;
  logic zigzag_seen_nxt;
  logic zigzag_down_r;
  logic zigzag_down_nxt;
  logic res_zigzag;

  // Requests to the bound unit
  logic count_one;
  logic loop_open;
  logic head_take;
  logic ext_take;
  logic start_elem;
  logic start_loop_end;
  logic start_end;
  logic product_stop;
  logic [DEPTH_W-1:0] depth;
  logic [BODY_W-1:0] body_id;
  logic product_done;
  logic product_first;
  logic product_overflow;
  logic product_resume;
  logic product_last;
  logic [BOUND_W-1:0] product;

  // Requests to the branch table
  logic scan_clear;
  logic branch_add;
  logic branch_landing_bad;
  logic branch_open_here;
  logic branch_full;
  logic branch_pending;

  // Results
  chk_err_e err_r;
  chk_err_e err_nxt;
  logic [PC_W-1:0] err_pc_r;
  logic [PC_W-1:0] err_pc_nxt;
  logic [BOUND_W-1:0] bound_r;
  logic [BOUND_W-1:0] bound_nxt;

  // Word decode
  logic word_valid;
  logic in_ext;
  opcode_e opcode;
  /* verilator lint_off UNUSEDSIGNAL */
  // Each view of the word reads only the fields that are checked

  insn_elem_t elem;
  insn_ext_t ext;
  insn_loop_t loop;
  insn_pat_t pat;
  insn_branch_t branch;
  insn_pause_t pause;
  /* verilator lint_on UNUSEDSIGNAL */
  logic elem_format_bad;
  logic sweep_undefined;
  logic addr_bad;
  chk_err_e hdr_err;
  logic hdr_dummy;
  logic hdr_conjugate;
  logic hdr_adjoining;
  logic [REP_SUM_W-1:0] hdr_all;
  logic [REP_SUM_W-1:0] hdr_reads;
  chk_err_e ext_err;
  logic ext_dummy;
  logic ext_conjugate;
  logic ext_adjoining;
  logic [REP_SUM_W-1:0] ext_all;
  logic [REP_SUM_W-1:0] ext_reads;

  // Check geometry and scrambles
  aq_prog_geom u_geom (
      .i_cfg(i_cfg),
      .o_geom_bad(geom_bad),
      .o_scramble_bad(scramble_bad),
      .o_refresh_bad(refresh_bad),
      .o_row_over_mask(row_over_mask),
      .o_col_over_mask(col_over_mask)
  );

  // Probe the sweep of every element header
  aq_prog_sweep u_sweep (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_cfg  (i_cfg),
      .i_elem (elem),
      .i_load (word_valid && !in_ext && (opcode == OPC_ELEM)),
      .o_valid(sweep_valid),
      .o_empty(sweep_empty)
  );

  // Check the operations of the header and of an extension word
  aq_prog_ops #(
      .SUM_W(REP_SUM_W)
  ) u_hdr_ops (
      .i_ops(elem.ops),
      .i_word(2'd0),
      .i_last(elem.ops_m1),
      .i_earlier('0),
      .o_err(hdr_err),
      .o_dummy(hdr_dummy),
      .o_conjugate(hdr_conjugate),
      .o_adjoining(hdr_adjoining),
      .o_all(hdr_all),
      .o_reads(hdr_reads)
  );

  aq_prog_ops #(
      .SUM_W(REP_SUM_W)
  ) u_ext_ops (
      .i_ops(ext.ops),
      .i_word(ext_index_r),
      .i_last(ops_m1_r),
      .i_earlier(prev_op_r),
      .o_err(ext_err),
      .o_dummy(ext_dummy),
      .o_conjugate(ext_conjugate),
      .o_adjoining(ext_adjoining),
      .o_all(ext_all),
      .o_reads(ext_reads)
  );

  // Match branches against the scanned words
  aq_prog_branch #(
      .BRANCHES(BRANCHES),
      .BODY_W  (BODY_W)
  ) u_branch (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_clear      (scan_clear),
      .i_retire     (word_valid),
      .i_word_pc    (word_pc_r),
      .i_in_ext     (in_ext),
      .i_body       (body_id),
      .i_add        (branch_add),
      .i_target     (branch.target),
      .o_landing_bad(branch_landing_bad),
      .o_open_here  (branch_open_here),
      .o_full       (branch_full),
      .o_pending    (branch_pending)
  );

  // Count the bound over the loop levels
  aq_prog_bound #(
      .SUM_W  (REP_SUM_W),
      .DEPTH_W(DEPTH_W),
      .BODY_W (BODY_W)
  ) u_bound (
      .clk             (clk),
      .rst_n           (rst_n),
      .i_reread        (LOOP_CNT_W'(i_cfg.reread)),
      .i_clear         (scan_clear),
      .i_tally         (count_one),
      .i_loop          (loop_open),
      .i_loop_count    (loop.count),
      .i_word_pc       (word_pc_r),
      .i_head          (head_take),
      .i_head_all      (hdr_all),
      .i_head_reads    (hdr_reads),
      .i_banks         ((BANK_FIELD_W + 1)'(elem.bank_hi - elem.bank_lo) + 1'b1),
      .i_rows          ((ROW_W + 1)'(elem.row_hi - elem.row_lo) + 1'b1),
      .i_cols          ((COL_W + 1)'(elem.col_hi - elem.col_lo) + 1'b1),
      .i_ext           (ext_take),
      .i_ext_all       (ext_all),
      .i_ext_reads     (ext_reads),
      .i_start_elem    (start_elem),
      .i_start_loop_end(start_loop_end),
      .i_start_end     (start_end),
      .i_stop          (product_stop),
      .o_depth         (depth),
      .o_body          (body_id),
      .o_done          (product_done),
      .o_first         (product_first),
      .o_overflow      (product_overflow),
      .o_resume        (product_resume),
      .o_last          (product_last),
      .o_result        (product)
  );

  // Decode the returned word
  assign word_valid = (state_r == ST_SCAN) && i_chk_rvalid;
  assign in_ext = (ext_left_r != '0);
  assign opcode = opcode_e'(i_chk_rdata[INSN_W-1-:4]);
  assign elem = insn_elem_t'(i_chk_rdata);
  assign ext = insn_ext_t'(i_chk_rdata);
  assign loop = insn_loop_t'(i_chk_rdata);
  assign pat = insn_pat_t'(i_chk_rdata);
  assign branch = insn_branch_t'(i_chk_rdata);
  assign pause = insn_pause_t'(i_chk_rdata);

  // Reject the column-order sweeps that the address generator does not define. It keeps
  // neither the first word of a row nor, with the tiled class, the row filter in that order.
  assign sweep_undefined = (elem.order == ORDER_COL) && ((elem.sel == SEL_ONE_PER_WL) ||
      ((elem.class_fn == CFN_TILE5) && (elem.sel >= SEL_WL_TC) && (elem.sel <= SEL_WL_LAST_TC)));
  assign elem_format_bad = (elem.ops_m1[OP_IDX_W-1:2] != elem.ext_words) ||
      (elem.order == order_e'(2'd3)) || (elem.sel > SEL_CHANGED_BASES) ||
      (elem.class_fn > CFN_RES_OPEN) || sweep_undefined;
  assign addr_bad = (elem.bank_lo > elem.bank_hi) ||
      (elem.bank_hi > BANK_FIELD_W'(i_cfg.banks_m1)) || (elem.row_lo > elem.row_hi) ||
      ((elem.row_hi & row_over_mask_r) != '0) || (elem.col_lo > elem.col_hi) ||
      ((elem.col_hi & col_over_mask_r) != '0);

  // Dummy reads need every row of the array, adjoining targets need whole word-line pairs and
  // conjugate targets need every conjugate row. A resistive-open zigzag needs an even row count and
  // the direction of the first one, so that the last word line of one pass and the first word line
  // of the next differ in parity.
  assign res_zigzag = (elem.order == ORDER_ZIGZAG) && (elem.class_fn == CFN_RES_OPEN);
  assign region_bad = (dummy_r && !rows_whole_r) || (adjoining_r && !rows_paired_r) ||
      (conjugate_r && !rows_conjugate_r) || zigzag_odd_r || zigzag_turn_r;
  assign product_stop = product_first && (region_bad || sweep_empty);

  // Scan sequencing
  always_comb begin
    state_nxt = state_r;
    calc_pc_nxt = calc_pc_r;
    fetch_pc_nxt = fetch_pc_r;
    ext_left_nxt = ext_left_r;
    ext_index_nxt = ext_index_r;
    ops_m1_nxt = ops_m1_r;
    prev_op_nxt = prev_op_r;
    dummy_nxt = dummy_r;
    rows_whole_nxt = rows_whole_r;
    zigzag_odd_nxt = zigzag_odd_r;
    adjoining_nxt = adjoining_r;
    rows_paired_nxt = rows_paired_r;
    conjugate_nxt = conjugate_r;
    rows_conjugate_nxt = rows_conjugate_r;
    zigzag_turn_nxt = zigzag_turn_r;
    zigzag_seen_nxt = zigzag_seen_r;
    zigzag_down_nxt = zigzag_down_r;
    err_nxt = err_r;
    err_pc_nxt = err_pc_r;
    bound_nxt = bound_r;
    scan_clear = 1'b0;
    branch_add = 1'b0;
    count_one = 1'b0;
    loop_open = 1'b0;
    head_take = 1'b0;
    ext_take = 1'b0;
    start_elem = 1'b0;
    start_loop_end = 1'b0;
    start_end = 1'b0;

    if (o_chk_req && i_chk_gnt) begin
      fetch_pc_nxt = fetch_pc_r + 1'b1;
    end

    unique case (state_r)
      ST_IDLE: begin
        if (i_start) begin
          state_nxt = ST_GEOM;
          err_nxt = CHK_OK;
          err_pc_nxt = '0;
          bound_nxt = '0;
        end
      end

      ST_GEOM: begin
        fetch_pc_nxt = '0;
        ext_left_nxt = '0;
        scan_clear = 1'b1;
        zigzag_seen_nxt = 1'b0;
        if (geom_bad) begin
          err_nxt   = CHK_GEOMETRY;
          state_nxt = ST_FINISH;
        end else if (scramble_bad) begin
          err_nxt   = CHK_SCRAMBLE;
          state_nxt = ST_FINISH;
        end else if (refresh_bad) begin
          err_nxt   = CHK_REFRESH;
          state_nxt = ST_FINISH;
        end else begin
          state_nxt = ST_SCAN;
        end
      end

      ST_SCAN: begin
        if (word_valid) begin
          if (branch_landing_bad) begin
            err_nxt = CHK_BRANCH_TARGET;
          end else if ((word_pc_r == LAST_PC) && (in_ext || (opcode != OPC_END))) begin
            err_nxt = CHK_NO_END;
          end else if (in_ext) begin
            // Extension word
            if (opcode != OPC_EXT) begin
              err_nxt = CHK_ELEM_FORMAT;
            end else if (ext_err != CHK_OK) begin
              err_nxt = ext_err;
            end else begin
              ext_take      = 1'b1;
              dummy_nxt     = dummy_r || ext_dummy;
              conjugate_nxt = conjugate_r || ext_conjugate;
              adjoining_nxt = adjoining_r || ext_adjoining;
              prev_op_nxt   = ext.ops[OPS_PER_WORD-1];
              ext_left_nxt  = ext_left_r - 1'b1;
              ext_index_nxt = ext_index_r + 1'b1;
              if (ext_left_r == 2'd1) begin
                state_nxt  = ST_CALC;
                start_elem = 1'b1;
              end
            end
          end else begin
            unique case (opcode)
              OPC_ELEM: begin
                if (elem_format_bad) begin
                  err_nxt = CHK_ELEM_FORMAT;
                end else if (addr_bad) begin
                  err_nxt = CHK_ADDR_RANGE;
                end else if (hdr_err != CHK_OK) begin
                  err_nxt = hdr_err;
                end else begin
                  head_take = 1'b1;
                  ops_m1_nxt = elem.ops_m1;
                  prev_op_nxt = elem.ops[OPS_PER_WORD-1];
                  dummy_nxt = hdr_dummy;
                  rows_whole_nxt = (elem.row_lo == '0) && ((elem.row_hi | row_over_mask_r) == '1);
                  zigzag_odd_nxt = res_zigzag && (elem.row_lo[0] == elem.row_hi[0]);
                  adjoining_nxt = hdr_adjoining;
                  rows_paired_nxt = !elem.row_lo[0] && elem.row_hi[0];
                  conjugate_nxt = hdr_conjugate;
                  // Bit 2 of the over mask marks an array of 4 rows or fewer. There the conjugate
                  // row is the adjoining row, elsewhere it is 3 rows away except at the edges.
                  rows_conjugate_nxt = row_over_mask_r[2] ? (!elem.row_lo[0] && elem.row_hi[0]) :
                      ((elem.row_lo[ROW_W-1:1] == '0) &&
                       ((elem.row_hi[ROW_W-1:1] | row_over_mask_r[ROW_W-1:1]) == '1));
                  zigzag_turn_nxt = res_zigzag && zigzag_seen_r && (elem.down != zigzag_down_r);
                  if (res_zigzag && !zigzag_seen_r) begin
                    zigzag_seen_nxt = 1'b1;
                    zigzag_down_nxt = elem.down;
                  end
                  ext_left_nxt  = elem.ext_words;
                  ext_index_nxt = 2'd1;
                  if (elem.ext_words == '0) begin
                    state_nxt  = ST_CALC;
                    start_elem = 1'b1;
                  end
                end
              end

              OPC_LOOP: begin
                if (depth == DEPTH_W'(LOOP_DEPTH)) begin
                  err_nxt = CHK_LOOP_DEPTH;
                end else if ((loop.count == '0) || (loop.count > LOOP_COUNT_MAX)) begin
                  err_nxt = CHK_COUNT_RANGE;
                end else begin
                  loop_open = 1'b1;
                end
              end

              OPC_LOOP_END: begin
                if (depth == '0) begin
                  err_nxt = CHK_LOOP_UNBALANCED;
                end else if (branch_open_here) begin
                  err_nxt = CHK_BRANCH_TARGET;
                end else begin
                  state_nxt = ST_CALC;
                  start_loop_end = 1'b1;
                end
              end

              OPC_PAT: begin
                if ((pat.op == PAT_SET_INDEX) && (pat.index >= PAT_INDEX_LIMIT)) begin
                  err_nxt = CHK_PATTERN;
                end else begin
                  count_one = 1'b1;
                end
              end

              OPC_BRANCH: begin
                if (branch.cond > COND_AGEN_EVENT) begin
                  err_nxt = CHK_ILLEGAL_OPCODE;
                end else if ((branch.target <= word_pc_r) || branch_full) begin
                  err_nxt = CHK_BRANCH_TARGET;
                end else begin
                  count_one  = 1'b1;
                  branch_add = 1'b1;
                end
              end

              OPC_PAUSE: begin
                if ((pause.cycles == '0) || (pause.cycles > PAUSE_MAX)) begin
                  err_nxt = CHK_COUNT_RANGE;
                end else begin
                  count_one = 1'b1;
                end
              end

              OPC_END: begin
                if (depth != '0) begin
                  err_nxt = CHK_LOOP_UNBALANCED;
                end else if (branch_pending) begin
                  err_nxt = CHK_BRANCH_TARGET;
                end else begin
                  state_nxt = ST_CALC;
                  start_end = 1'b1;
                end
              end

              default: begin
                err_nxt = CHK_ILLEGAL_OPCODE;
              end
            endcase
          end

          // Stop on an error. Before a bound step, rewind the fetch to pc + 1, because
          // that word was already requested in this cycle and is dropped.
          if (err_nxt != CHK_OK) begin
            err_pc_nxt = word_pc_r;
            state_nxt  = ST_FINISH;
          end else if (state_nxt == ST_CALC) begin
            calc_pc_nxt  = word_pc_r;
            fetch_pc_nxt = {1'b0, word_pc_r} + 1'b1;
          end
        end
      end

      ST_CALC: begin
        if (product_done) begin
          if (product_first && region_bad) begin
            err_nxt = CHK_REGION;
            err_pc_nxt = calc_pc_r;
            state_nxt = ST_FINISH;
          end else if (product_first && sweep_empty) begin
            err_nxt = CHK_EMPTY_SWEEP;
            err_pc_nxt = calc_pc_r;
            state_nxt = ST_FINISH;
          end else if (product_overflow) begin
            err_nxt = CHK_BOUND_OVERFLOW;
            err_pc_nxt = calc_pc_r;
            state_nxt = ST_FINISH;
          end else if (product_resume) begin
            ext_left_nxt = '0;
            state_nxt = ST_SCAN;
          end else if (product_last) begin
            bound_nxt = product;
            state_nxt = ST_FINISH;
          end
        end
      end

      default: begin
        state_nxt = ST_IDLE;
      end
    endcase
  end

  // Control state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r    <= ST_IDLE;
      fetch_pc_r <= '0;
      ext_left_r <= '0;
      err_r      <= CHK_OK;
      err_pc_r   <= '0;
      bound_r    <= '0;
    end else begin
      state_r    <= state_nxt;
      fetch_pc_r <= fetch_pc_nxt;
      ext_left_r <= ext_left_nxt;
      err_r      <= err_nxt;
      err_pc_r   <= err_pc_nxt;
      bound_r    <= (state_nxt == ST_FINISH && err_nxt != CHK_OK) ? '0 : bound_nxt;
    end
  end

  // Datapath state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_pc_r        <= '0;
      calc_pc_r        <= '0;
      row_over_mask_r  <= '0;
      col_over_mask_r  <= '0;
      ext_index_r      <= '0;
      ops_m1_r         <= '0;
      prev_op_r        <= '0;
      dummy_r          <= 1'b0;
      rows_whole_r     <= 1'b0;
      zigzag_odd_r     <= 1'b0;
      adjoining_r      <= 1'b0;
      rows_paired_r    <= 1'b0;
      conjugate_r      <= 1'b0;
      rows_conjugate_r <= 1'b0;
      zigzag_turn_r    <= 1'b0;
      zigzag_seen_r    <= 1'b0;
      zigzag_down_r    <= 1'b0;
    end else begin
      if (o_chk_req && i_chk_gnt) begin
        word_pc_r <= o_chk_addr;
      end
      if (state_r == ST_GEOM) begin
        row_over_mask_r <= row_over_mask;
        col_over_mask_r <= col_over_mask;
      end
      calc_pc_r        <= calc_pc_nxt;
      ext_index_r      <= ext_index_nxt;
      ops_m1_r         <= ops_m1_nxt;
      prev_op_r        <= prev_op_nxt;
      dummy_r          <= dummy_nxt;
      rows_whole_r     <= rows_whole_nxt;
      zigzag_odd_r     <= zigzag_odd_nxt;
      adjoining_r      <= adjoining_nxt;
      rows_paired_r    <= rows_paired_nxt;
      conjugate_r      <= conjugate_nxt;
      rows_conjugate_r <= rows_conjugate_nxt;
      zigzag_turn_r    <= zigzag_turn_nxt;
      zigzag_seen_r    <= zigzag_seen_nxt;
      zigzag_down_r    <= zigzag_down_nxt;
    end
  end

  assign o_chk_req = (state_r == ST_SCAN) && !fetch_pc_r[PC_W];
  assign o_chk_addr = fetch_pc_r[PC_W-1:0];
  assign o_busy = (state_r != ST_IDLE);
  assign o_done = (state_r == ST_FINISH);
  assign o_err = err_r;
  assign o_err_pc = err_pc_r;
  assign o_bound = bound_r;

`ifndef SYNTHESIS
  a_req_only_scanning :
  assert property (@(posedge clk) disable iff (!rst_n) o_chk_req |-> (state_r == ST_SCAN));
  a_done_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) o_done |=> !o_done);
  a_ok_has_no_pc :
  assert property (@(posedge clk) disable iff (!rst_n) (o_done && (o_err == CHK_OK)) |-> (o_err_pc == '0));
  a_sweep_probed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_r == ST_CALC) && product_first && product_done |-> sweep_valid);
  a_no_word_while_calc :
  assert property (@(posedge clk) disable iff (!rst_n) (state_r == ST_CALC) && !$past(
      state_r == ST_SCAN
  ) |-> !i_chk_rvalid);
  a_product_only_in_calc :
  assert property (@(posedge clk) disable iff (!rst_n) product_done |-> (state_r == ST_CALC));
  a_whole_rows_hold_conjugates :
  assert property (@(posedge clk) disable iff (!rst_n) rows_whole_r |-> rows_conjugate_r);
`endif

endmodule
