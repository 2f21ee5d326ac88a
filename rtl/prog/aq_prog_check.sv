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
  localparam int unsigned TALLY_W = PC_W + 1;
  localparam int unsigned REP_SUM_W = 9;
  localparam int unsigned STEP_SUM_W = 13;
  localparam int unsigned NB_W = BANK_FIELD_W + 1;
  localparam int unsigned NR_W = ROW_W + 1;
  localparam int unsigned NC_W = COL_W + 1;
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

  // Bound arithmetic steps, each one multiply-accumulate
  typedef enum logic [3:0] {
    CALC_STEPS,
    CALC_ROW_COL,
    CALC_WORDS,
    CALC_ELEM,
    CALC_ELEM_FOLD,
    CALC_BODY,
    CALC_PARENT_FOLD,
    CALC_LOOP,
    CALC_END
  } calc_e;

  // Result of checking the operations of one word
  typedef struct packed {
    chk_err_e             err;
    logic                 dummy;
    logic [REP_SUM_W-1:0] all;
    logic [REP_SUM_W-1:0] reads;
  } ops_result_t;

  state_e state_r;
  state_e state_nxt;
  calc_e calc_r;
  calc_e calc_nxt;
  logic calc_go_r;
  logic calc_go_nxt;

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
  logic [REP_SUM_W-1:0] rep_all_r;
  logic [REP_SUM_W-1:0] rep_all_nxt;
  logic [REP_SUM_W-1:0] rep_reads_r;
  logic [REP_SUM_W-1:0] rep_reads_nxt;
  logic [NB_W-1:0] banks_r;
  logic [NB_W-1:0] banks_nxt;
  logic [NR_W-1:0] rows_r;
  logic [NR_W-1:0] rows_nxt;
  logic [NC_W-1:0] cols_r;
  logic [NC_W-1:0] cols_nxt;
  logic dummy_r;
  logic dummy_nxt;
  logic rows_whole_r;
  logic rows_whole_nxt;
  logic pair_cut_r;
  logic pair_cut_nxt;
  logic region_bad;

  // Loop levels and partial sums
  logic [DEPTH_W-1:0] depth_r;
  logic [DEPTH_W-1:0] depth_nxt;
  logic [LEVELS-1:0][BOUND_W-1:0] sum_r;
  logic [LEVELS-1:0][BOUND_W-1:0] sum_nxt;
  logic [LEVELS-1:0][TALLY_W-1:0] tally_r;
  logic [LEVELS-1:0][TALLY_W-1:0] tally_nxt;
  logic [LEVELS-1:0][LOOP_CNT_W-1:0] count_r;
  logic [LEVELS-1:0][LOOP_CNT_W-1:0] count_nxt;
  logic [LEVELS-1:0][PC_W-1:0] loop_pc_r;
  logic [LEVELS-1:0][PC_W-1:0] loop_pc_nxt;
  logic [BODY_W-1:0] body_id;
  logic [DEPTH_W-1:0] parent;

  // Intermediate products
  logic [STEP_SUM_W-1:0] steps_r;
  logic [STEP_SUM_W-1:0] steps_nxt;
  logic [BOUND_W-1:0] value_r;
  logic [BOUND_W-1:0] value_nxt;

  // Pending branches
  logic [BRANCHES-1:0] br_valid_r;
  logic [BRANCHES-1:0] br_valid_nxt;
  logic [BRANCHES-1:0][PC_W-1:0] br_target_r;
  logic [BRANCHES-1:0][PC_W-1:0] br_target_nxt;
  logic [BRANCHES-1:0][BODY_W-1:0] br_body_r;
  logic [BRANCHES-1:0][BODY_W-1:0] br_body_nxt;
  logic [BRANCHES-1:0] br_hit;
  logic [BRANCHES-1:0] br_left;
  logic [BRANCHES-1:0] br_free;
  logic [BRANCHES-1:0] br_slot;
  logic br_landing_bad;
  logic br_open_here;

  // Results
  chk_err_e err_r;
  chk_err_e err_nxt;
  logic [PC_W-1:0] err_pc_r;
  logic [PC_W-1:0] err_pc_nxt;
  logic [BOUND_W-1:0] bound_r;
  logic [BOUND_W-1:0] bound_nxt;

  // Multiplier
  logic mul_start;
  logic [BOUND_W-1:0] mul_init;
  logic [BOUND_W-1:0] mul_a;
  logic [LOOP_CNT_W-1:0] mul_b;
  logic mul_busy;
  logic mul_done;
  logic [BOUND_W-1:0] mul_result;
  logic mul_overflow;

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
  ops_result_t hdr_ops;
  ops_result_t ext_ops;

  // Check the operations of one word
  function automatic ops_result_t check_ops(input uop_t [OPS_PER_WORD-1:0] ops,
                                            input logic [1:0] word, input logic [OP_IDX_W-1:0] last,
                                            input uop_t earlier);
    ops_result_t result;
    /* verilator lint_off UNUSEDSIGNAL */
    // The write bit and source of the partner do not matter for a pair
    uop_t prev;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [OP_IDX_W:0] index;
    logic class_src;
    logic format_bad;
    logic link_bad;
    result.err   = CHK_OK;
    result.dummy = 1'b0;
    result.all   = '0;
    result.reads = '0;
    for (int i = 0; i < OPS_PER_WORD; i++) begin
      index = {1'b0, word, 2'(i)};
      prev = (i == 0) ? earlier : ops[i-1];
      class_src = (ops[i].src == SRC_CLASS) || (ops[i].src == SRC_CLASS_N);
      format_bad = class_src && (ops[i].target != TGT_CURRENT);
      link_bad = ops[i].link && ((index == '0) || prev.link || (ops[i].repeat_m1 != '0) ||
                                 (prev.repeat_m1 != '0) || (ops[i].guard != prev.guard) ||
                                 (ops[i].target != prev.target));
      if (index <= {1'b0, last}) begin
        if (result.err == CHK_OK) begin
          if (format_bad) begin
            result.err = CHK_ELEM_FORMAT;
          end else if (link_bad) begin
            result.err = CHK_PAIR_LINK;
          end
        end
        result.dummy = result.dummy || (ops[i].target == TGT_DUMMY);
        result.all = result.all + REP_SUM_W'(ops[i].repeat_m1) + 1'b1;
        if (!ops[i].write) begin
          result.reads = result.reads + REP_SUM_W'(ops[i].repeat_m1) + 1'b1;
        end
      end
    end
    return result;
  endfunction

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
  // Dummy reads need every row of the array, and a resistive-open zigzag needs whole word-line
  // pairs so that the last word line of one pass and the first of the next differ in parity
  assign region_bad = (dummy_r && !rows_whole_r) || pair_cut_r;

  assign hdr_ops = check_ops(elem.ops, 2'd0, elem.ops_m1, '0);
  assign ext_ops = check_ops(ext.ops, ext_index_r, ops_m1_r, prev_op_r);

  // Identify the innermost loop body
  assign body_id = (depth_r == '0) ? '0 : {1'b1, loop_pc_r[depth_r]};
  assign parent = depth_r - 1'b1;

  // Match pending branches against this word
  always_comb begin
    br_landing_bad = 1'b0;
    br_open_here   = 1'b0;
    for (int i = 0; i < BRANCHES; i++) begin
      br_hit[i] = br_valid_r[i] && (br_target_r[i] == word_pc_r);
      if (br_hit[i] && (in_ext || (br_body_r[i] != body_id))) begin
        br_landing_bad = 1'b1;
      end
      br_left[i] = br_valid_r[i] && !br_hit[i];
      if (br_left[i] && (br_body_r[i] == body_id)) begin
        br_open_here = 1'b1;
      end
    end
    br_free = ~br_left;
    br_slot = br_free & (~br_free + 1'b1);
  end

  // Scan and bound sequencing
  always_comb begin
    state_nxt = state_r;
    calc_nxt = calc_r;
    calc_go_nxt = 1'b0;
    calc_pc_nxt = calc_pc_r;
    fetch_pc_nxt = fetch_pc_r;
    ext_left_nxt = ext_left_r;
    ext_index_nxt = ext_index_r;
    ops_m1_nxt = ops_m1_r;
    prev_op_nxt = prev_op_r;
    rep_all_nxt = rep_all_r;
    rep_reads_nxt = rep_reads_r;
    banks_nxt = banks_r;
    rows_nxt = rows_r;
    cols_nxt = cols_r;
    dummy_nxt = dummy_r;
    rows_whole_nxt = rows_whole_r;
    pair_cut_nxt = pair_cut_r;
    depth_nxt = depth_r;
    sum_nxt = sum_r;
    tally_nxt = tally_r;
    count_nxt = count_r;
    loop_pc_nxt = loop_pc_r;
    steps_nxt = steps_r;
    value_nxt = value_r;
    br_valid_nxt = br_valid_r;
    br_target_nxt = br_target_r;
    br_body_nxt = br_body_r;
    err_nxt = err_r;
    err_pc_nxt = err_pc_r;
    bound_nxt = bound_r;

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
        depth_nxt = '0;
        sum_nxt = '0;
        tally_nxt = '0;
        br_valid_nxt = '0;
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
          // Retire branches that land here
          br_valid_nxt = br_left;

          if (br_landing_bad) begin
            err_nxt = CHK_BRANCH_TARGET;
          end else if ((word_pc_r == LAST_PC) && (in_ext || (opcode != OPC_END))) begin
            err_nxt = CHK_NO_END;
          end else if (in_ext) begin
            // Extension word
            if (opcode != OPC_EXT) begin
              err_nxt = CHK_ELEM_FORMAT;
            end else if (ext_ops.err != CHK_OK) begin
              err_nxt = ext_ops.err;
            end else begin
              rep_all_nxt   = rep_all_r + ext_ops.all;
              rep_reads_nxt = rep_reads_r + ext_ops.reads;
              dummy_nxt     = dummy_r || ext_ops.dummy;
              prev_op_nxt   = ext.ops[OPS_PER_WORD-1];
              ext_left_nxt  = ext_left_r - 1'b1;
              ext_index_nxt = ext_index_r + 1'b1;
              if (ext_left_r == 2'd1) begin
                state_nxt = ST_CALC;
                calc_nxt = CALC_STEPS;
                calc_go_nxt = 1'b1;
              end
            end
          end else begin
            unique case (opcode)
              OPC_ELEM: begin
                if (elem_format_bad) begin
                  err_nxt = CHK_ELEM_FORMAT;
                end else if (addr_bad) begin
                  err_nxt = CHK_ADDR_RANGE;
                end else if (hdr_ops.err != CHK_OK) begin
                  err_nxt = hdr_ops.err;
                end else begin
                  ops_m1_nxt = elem.ops_m1;
                  prev_op_nxt = elem.ops[OPS_PER_WORD-1];
                  rep_all_nxt = hdr_ops.all;
                  rep_reads_nxt = hdr_ops.reads;
                  dummy_nxt = hdr_ops.dummy;
                  rows_whole_nxt = (elem.row_lo == '0) && ((elem.row_hi | row_over_mask_r) == '1);
                  pair_cut_nxt = (elem.order == ORDER_ZIGZAG) && (elem.class_fn == CFN_RES_OPEN) &&
                      (elem.row_lo[0] == elem.row_hi[0]);
                  banks_nxt = NB_W'(elem.bank_hi - elem.bank_lo) + 1'b1;
                  rows_nxt = NR_W'(elem.row_hi - elem.row_lo) + 1'b1;
                  cols_nxt = NC_W'(elem.col_hi - elem.col_lo) + 1'b1;
                  ext_left_nxt = elem.ext_words;
                  ext_index_nxt = 2'd1;
                  if (elem.ext_words == '0) begin
                    state_nxt = ST_CALC;
                    calc_nxt = CALC_STEPS;
                    calc_go_nxt = 1'b1;
                  end
                end
              end

              OPC_LOOP: begin
                if (depth_r == DEPTH_W'(LOOP_DEPTH)) begin
                  err_nxt = CHK_LOOP_DEPTH;
                end else if ((loop.count == '0) || (loop.count > LOOP_COUNT_MAX)) begin
                  err_nxt = CHK_COUNT_RANGE;
                end else begin
                  tally_nxt[depth_r] = tally_r[depth_r] + 1'b1;
                  depth_nxt = depth_r + 1'b1;
                  sum_nxt[depth_nxt] = '0;
                  tally_nxt[depth_nxt] = '0;
                  count_nxt[depth_nxt] = loop.count;
                  loop_pc_nxt[depth_nxt] = word_pc_r;
                end
              end

              OPC_LOOP_END: begin
                if (depth_r == '0) begin
                  err_nxt = CHK_LOOP_UNBALANCED;
                end else if (br_open_here) begin
                  err_nxt = CHK_BRANCH_TARGET;
                end else begin
                  state_nxt = ST_CALC;
                  calc_nxt = CALC_BODY;
                  calc_go_nxt = 1'b1;
                end
              end

              OPC_PAT: begin
                if ((pat.op == PAT_SET_INDEX) && (pat.index >= PAT_INDEX_LIMIT)) begin
                  err_nxt = CHK_PATTERN;
                end else begin
                  tally_nxt[depth_r] = tally_r[depth_r] + 1'b1;
                end
              end

              OPC_BRANCH: begin
                if (branch.cond > COND_AGEN_EVENT) begin
                  err_nxt = CHK_ILLEGAL_OPCODE;
                end else if ((branch.target <= word_pc_r) || (br_free == '0)) begin
                  err_nxt = CHK_BRANCH_TARGET;
                end else begin
                  tally_nxt[depth_r] = tally_r[depth_r] + 1'b1;
                  for (int i = 0; i < BRANCHES; i++) begin
                    if (br_slot[i]) begin
                      br_valid_nxt[i]  = 1'b1;
                      br_target_nxt[i] = branch.target;
                      br_body_nxt[i]   = body_id;
                    end
                  end
                end
              end

              OPC_PAUSE: begin
                if ((pause.cycles == '0) || (pause.cycles > PAUSE_MAX)) begin
                  err_nxt = CHK_COUNT_RANGE;
                end else begin
                  tally_nxt[depth_r] = tally_r[depth_r] + 1'b1;
                end
              end

              OPC_END: begin
                if (depth_r != '0) begin
                  err_nxt = CHK_LOOP_UNBALANCED;
                end else if (br_left != '0) begin
                  err_nxt = CHK_BRANCH_TARGET;
                end else begin
                  state_nxt = ST_CALC;
                  calc_nxt = CALC_END;
                  calc_go_nxt = 1'b1;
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
        if (mul_done) begin
          if ((calc_r == CALC_STEPS) && region_bad) begin
            err_nxt = CHK_REGION;
            err_pc_nxt = calc_pc_r;
            state_nxt = ST_FINISH;
          end else if ((calc_r == CALC_STEPS) && sweep_empty) begin
            err_nxt = CHK_EMPTY_SWEEP;
            err_pc_nxt = calc_pc_r;
            state_nxt = ST_FINISH;
          end else if (mul_overflow) begin
            err_nxt = CHK_BOUND_OVERFLOW;
            err_pc_nxt = calc_pc_r;
            state_nxt = ST_FINISH;
          end else begin
            calc_go_nxt = 1'b1;
            unique case (calc_r)
              CALC_STEPS: begin
                steps_nxt = STEP_SUM_W'(mul_result);
                calc_nxt  = CALC_ROW_COL;
              end
              CALC_ROW_COL: begin
                value_nxt = mul_result;
                calc_nxt  = CALC_WORDS;
              end
              CALC_WORDS: begin
                value_nxt = mul_result;
                calc_nxt  = CALC_ELEM;
              end
              CALC_ELEM: begin
                value_nxt = mul_result;
                calc_nxt  = CALC_ELEM_FOLD;
              end
              CALC_ELEM_FOLD: begin
                sum_nxt[depth_r] = mul_result;
                tally_nxt[depth_r] = '0;
                ext_left_nxt = '0;
                calc_go_nxt = 1'b0;
                state_nxt = ST_SCAN;
              end
              CALC_BODY: begin
                value_nxt = mul_result;
                calc_nxt  = CALC_PARENT_FOLD;
              end
              CALC_PARENT_FOLD: begin
                sum_nxt[parent] = mul_result;
                tally_nxt[parent] = '0;
                calc_nxt = CALC_LOOP;
              end
              CALC_LOOP: begin
                sum_nxt[parent] = mul_result;
                depth_nxt = parent;
                calc_go_nxt = 1'b0;
                state_nxt = ST_SCAN;
              end
              default: begin
                bound_nxt   = mul_result;
                calc_go_nxt = 1'b0;
                state_nxt   = ST_FINISH;
              end
            endcase
          end
        end
      end

      default: begin
        state_nxt = ST_IDLE;
      end
    endcase
  end

  // Select the multiplier operands of each step
  always_comb begin
    mul_start = calc_go_r;
    mul_init = '0;
    mul_a = '0;
    mul_b = LOOP_CNT_W'(1);
    unique case (calc_r)
      CALC_STEPS: begin
        mul_init = BOUND_W'(rep_all_r);
        mul_a = BOUND_W'(rep_reads_r);
        mul_b = LOOP_CNT_W'(i_cfg.reread);
      end
      CALC_ROW_COL: begin
        mul_a = BOUND_W'(rows_r);
        mul_b = LOOP_CNT_W'(cols_r);
      end
      CALC_WORDS: begin
        mul_a = value_r;
        mul_b = LOOP_CNT_W'(banks_r);
      end
      CALC_ELEM: begin
        mul_init = sum_r[depth_r];
        mul_a = value_r;
        mul_b = LOOP_CNT_W'(steps_r);
      end
      CALC_ELEM_FOLD: begin
        mul_init = value_r;
        mul_a = BOUND_W'(tally_r[depth_r]) + 1'b1;
      end
      CALC_BODY: begin
        mul_init = sum_r[depth_r];
        mul_a = BOUND_W'(tally_r[depth_r]) + 1'b1;
      end
      CALC_PARENT_FOLD: begin
        mul_init = sum_r[parent];
        mul_a = BOUND_W'(tally_r[parent]);
      end
      CALC_LOOP: begin
        mul_init = sum_r[parent];
        mul_a = value_r;
        mul_b = count_r[depth_r];
      end
      default: begin
        mul_init = sum_r[0];
        mul_a = BOUND_W'(tally_r[0]) + 1'b1;
      end
    endcase
  end

  aq_prog_mul #(
      .A_W(BOUND_W),
      .B_W(LOOP_CNT_W)
  ) u_mul (
      .clk(clk),
      .rst_n(rst_n),
      .i_start(mul_start),
      .i_init(mul_init),
      .i_a(mul_a),
      .i_b(mul_b),
      .o_busy(mul_busy),
      .o_done(mul_done),
      .o_result(mul_result),
      .o_overflow(mul_overflow)
  );

  // Control state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r    <= ST_IDLE;
      calc_r     <= CALC_STEPS;
      calc_go_r  <= 1'b0;
      fetch_pc_r <= '0;
      ext_left_r <= '0;
      depth_r    <= '0;
      br_valid_r <= '0;
      err_r      <= CHK_OK;
      err_pc_r   <= '0;
      bound_r    <= '0;
    end else begin
      state_r    <= state_nxt;
      calc_r     <= calc_nxt;
      calc_go_r  <= calc_go_nxt;
      fetch_pc_r <= fetch_pc_nxt;
      ext_left_r <= ext_left_nxt;
      depth_r    <= depth_nxt;
      br_valid_r <= br_valid_nxt;
      err_r      <= err_nxt;
      err_pc_r   <= err_pc_nxt;
      bound_r    <= (state_nxt == ST_FINISH && err_nxt != CHK_OK) ? '0 : bound_nxt;
    end
  end

  // Datapath state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_pc_r       <= '0;
      calc_pc_r       <= '0;
      row_over_mask_r <= '0;
      col_over_mask_r <= '0;
      ext_index_r     <= '0;
      ops_m1_r        <= '0;
      prev_op_r       <= '0;
      rep_all_r       <= '0;
      rep_reads_r     <= '0;
      banks_r         <= '0;
      rows_r          <= '0;
      cols_r          <= '0;
      dummy_r         <= 1'b0;
      rows_whole_r    <= 1'b0;
      pair_cut_r      <= 1'b0;
      sum_r           <= '0;
      tally_r         <= '0;
      count_r         <= '0;
      loop_pc_r       <= '0;
      steps_r         <= '0;
      value_r         <= '0;
      br_target_r     <= '0;
      br_body_r       <= '0;
    end else begin
      if (o_chk_req && i_chk_gnt) begin
        word_pc_r <= o_chk_addr;
      end
      if (state_r == ST_GEOM) begin
        row_over_mask_r <= row_over_mask;
        col_over_mask_r <= col_over_mask;
      end
      calc_pc_r   <= calc_pc_nxt;
      ext_index_r <= ext_index_nxt;
      ops_m1_r    <= ops_m1_nxt;
      prev_op_r   <= prev_op_nxt;
      rep_all_r   <= rep_all_nxt;
      rep_reads_r <= rep_reads_nxt;
      banks_r     <= banks_nxt;
      rows_r      <= rows_nxt;
      cols_r      <= cols_nxt;
      dummy_r     <= dummy_nxt;
      rows_whole_r <= rows_whole_nxt;
      pair_cut_r  <= pair_cut_nxt;
      sum_r       <= sum_nxt;
      tally_r     <= tally_nxt;
      count_r     <= count_nxt;
      loop_pc_r   <= loop_pc_nxt;
      steps_r     <= steps_nxt;
      value_r     <= value_nxt;
      br_target_r <= br_target_nxt;
      br_body_r   <= br_body_nxt;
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
  a_depth_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) depth_r <= DEPTH_W'(LOOP_DEPTH));
  a_mul_idle_on_go :
  assert property (@(posedge clk) disable iff (!rst_n) mul_start |-> !mul_busy);
  a_req_only_scanning :
  assert property (@(posedge clk) disable iff (!rst_n) o_chk_req |-> (state_r == ST_SCAN));
  a_done_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) o_done |=> !o_done);
  a_ok_has_no_pc :
  assert property (@(posedge clk) disable iff (!rst_n) (o_done && (o_err == CHK_OK)) |-> (o_err_pc == '0));
  a_sweep_probed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_r == ST_CALC) && (calc_r == CALC_STEPS) && mul_done |-> sweep_valid);
  a_no_word_while_calc :
  assert property (@(posedge clk) disable iff (!rst_n) (state_r == ST_CALC) && !$past(
      state_r == ST_SCAN
  ) |-> !i_chk_rvalid);
`endif

endmodule
