// Program bound over the loop levels

module aq_prog_bound
  import aq_pkg::*;
#(
    parameter int unsigned SUM_W   = 9,
    parameter int unsigned DEPTH_W = $clog2(LOOP_DEPTH + 1),
    parameter int unsigned BODY_W  = PC_W + 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [LOOP_CNT_W-1:0] i_reread,
    input  logic                  i_clear,
    input  logic                  i_tally,
    input  logic                  i_loop,
    input  logic [LOOP_CNT_W-1:0] i_loop_count,
    input  logic [      PC_W-1:0] i_word_pc,
    input  logic                  i_head,
    input  logic [     SUM_W-1:0] i_head_all,
    input  logic [     SUM_W-1:0] i_head_reads,
    input  logic [BANK_FIELD_W:0] i_banks,
    input  logic [       ROW_W:0] i_rows,
    input  logic [       COL_W:0] i_cols,
    input  logic                  i_ext,
    input  logic [     SUM_W-1:0] i_ext_all,
    input  logic [     SUM_W-1:0] i_ext_reads,
    input  logic                  i_start_elem,
    input  logic                  i_start_loop_end,
    input  logic                  i_start_end,
    input  logic                  i_stop,
    output logic [   DEPTH_W-1:0] o_depth,
    output logic [    BODY_W-1:0] o_body,
    output logic                  o_done,
    output logic                  o_first,
    output logic                  o_overflow,
    output logic                  o_resume,
    output logic                  o_last,
    output logic [   BOUND_W-1:0] o_result
);

  localparam int unsigned LEVELS = LOOP_DEPTH + 1;
  localparam int unsigned TALLY_W = PC_W + 1;
  localparam int unsigned STEP_SUM_W = 13;
  localparam int unsigned NB_W = BANK_FIELD_W + 1;
  localparam int unsigned NR_W = ROW_W + 1;
  localparam int unsigned NC_W = COL_W + 1;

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

  calc_e calc_r;
  calc_e calc_nxt;
  logic calc_go_r;
  logic calc_go_nxt;
  logic advance;

  // Element being counted
  logic [SUM_W-1:0] rep_all_r;
  logic [SUM_W-1:0] rep_all_nxt;
  logic [SUM_W-1:0] rep_reads_r;
  logic [SUM_W-1:0] rep_reads_nxt;
  logic [NB_W-1:0] banks_r;
  logic [NB_W-1:0] banks_nxt;
  logic [NR_W-1:0] rows_r;
  logic [NR_W-1:0] rows_nxt;
  logic [NC_W-1:0] cols_r;
  logic [NC_W-1:0] cols_nxt;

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
  logic [DEPTH_W-1:0] parent;

  // Intermediate products
  logic [STEP_SUM_W-1:0] steps_r;
  logic [STEP_SUM_W-1:0] steps_nxt;
  logic [BOUND_W-1:0] value_r;
  logic [BOUND_W-1:0] value_nxt;

  // Multiplier
  logic mul_start;
  logic [BOUND_W-1:0] mul_init;
  logic [BOUND_W-1:0] mul_a;
  logic [LOOP_CNT_W-1:0] mul_b;
  logic mul_busy;
  logic mul_done;
  logic [BOUND_W-1:0] mul_result;
  logic mul_overflow;

  assign parent  = depth_r - 1'b1;
  assign advance = mul_done && !mul_overflow && !i_stop;

  // Count instructions, open loops and step through the products
  always_comb begin
    calc_nxt = calc_r;
    calc_go_nxt = 1'b0;
    rep_all_nxt = rep_all_r;
    rep_reads_nxt = rep_reads_r;
    banks_nxt = banks_r;
    rows_nxt = rows_r;
    cols_nxt = cols_r;
    depth_nxt = depth_r;
    sum_nxt = sum_r;
    tally_nxt = tally_r;
    count_nxt = count_r;
    loop_pc_nxt = loop_pc_r;
    steps_nxt = steps_r;
    value_nxt = value_r;

    if (i_clear) begin
      depth_nxt = '0;
      sum_nxt   = '0;
      tally_nxt = '0;
    end

    if (i_tally) begin
      tally_nxt[depth_r] = tally_r[depth_r] + 1'b1;
    end

    if (i_loop) begin
      tally_nxt[depth_r] = tally_r[depth_r] + 1'b1;
      depth_nxt = depth_r + 1'b1;
      sum_nxt[depth_nxt] = '0;
      tally_nxt[depth_nxt] = '0;
      count_nxt[depth_nxt] = i_loop_count;
      loop_pc_nxt[depth_nxt] = i_word_pc;
    end

    if (i_head) begin
      rep_all_nxt = i_head_all;
      rep_reads_nxt = i_head_reads;
      banks_nxt = i_banks;
      rows_nxt = i_rows;
      cols_nxt = i_cols;
    end

    if (i_ext) begin
      rep_all_nxt   = rep_all_r + i_ext_all;
      rep_reads_nxt = rep_reads_r + i_ext_reads;
    end

    if (i_start_elem) begin
      calc_nxt = CALC_STEPS;
      calc_go_nxt = 1'b1;
    end else if (i_start_loop_end) begin
      calc_nxt = CALC_BODY;
      calc_go_nxt = 1'b1;
    end else if (i_start_end) begin
      calc_nxt = CALC_END;
      calc_go_nxt = 1'b1;
    end

    if (advance) begin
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
          calc_go_nxt = 1'b0;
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
        end
        default: begin
          calc_go_nxt = 1'b0;
        end
      endcase
    end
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
        mul_b = i_reread;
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
      calc_r    <= CALC_STEPS;
      calc_go_r <= 1'b0;
      depth_r   <= '0;
    end else begin
      calc_r    <= calc_nxt;
      calc_go_r <= calc_go_nxt;
      depth_r   <= depth_nxt;
    end
  end

  // Datapath state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rep_all_r   <= '0;
      rep_reads_r <= '0;
      banks_r     <= '0;
      rows_r      <= '0;
      cols_r      <= '0;
      sum_r       <= '0;
      tally_r     <= '0;
      count_r     <= '0;
      loop_pc_r   <= '0;
      steps_r     <= '0;
      value_r     <= '0;
    end else begin
      rep_all_r   <= rep_all_nxt;
      rep_reads_r <= rep_reads_nxt;
      banks_r     <= banks_nxt;
      rows_r      <= rows_nxt;
      cols_r      <= cols_nxt;
      sum_r       <= sum_nxt;
      tally_r     <= tally_nxt;
      count_r     <= count_nxt;
      loop_pc_r   <= loop_pc_nxt;
      steps_r     <= steps_nxt;
      value_r     <= value_nxt;
    end
  end

  // Identify the innermost loop body
  assign o_body = (depth_r == '0) ? '0 : {1'b1, loop_pc_r[depth_r]};
  assign o_depth = depth_r;
  assign o_done = mul_done;
  assign o_first = (calc_r == CALC_STEPS);
  assign o_overflow = mul_overflow;
  assign o_resume = advance && ((calc_r == CALC_ELEM_FOLD) || (calc_r == CALC_LOOP));
  assign o_last = advance && (calc_r == CALC_END);
  assign o_result = mul_result;

`ifndef SYNTHESIS
  a_depth_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) depth_r <= DEPTH_W'(LOOP_DEPTH));
  a_mul_idle_on_go :
  assert property (@(posedge clk) disable iff (!rst_n) mul_start |-> !mul_busy);
  a_start_while_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (i_start_elem || i_start_loop_end || i_start_end) |-> !mul_busy && !calc_go_r);
  a_loop_end_has_level :
  assert property (@(posedge clk) disable iff (!rst_n) i_start_loop_end |-> (depth_r != '0));
`endif

endmodule
