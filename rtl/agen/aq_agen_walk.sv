// Address generator walker

module aq_agen_walk
  import aq_pkg::*;
  import aq_agen_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        i_flush,
    input  logic        i_start,
    // Only the visiting fields of the sweep and tables are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  agen_sweep_t i_sweep,
    input  agen_table_t i_table,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        i_adv,
    output logic        o_busy,
    output logic        o_pos_valid,
    output walk_pos_t   o_pos
);

  typedef enum logic [1:0] {
    WALK_IDLE = 2'd0,
    WALK_SEEK = 2'd1,
    WALK_EMIT = 2'd2,
    WALK_HOLD = 2'd3
  } walk_state_e;

  localparam int unsigned STEP_W = 4;

  walk_state_e state_r;
  walk_state_e state_nxt;
  logic [BANK_W-1:0] bank_r;
  logic [BANK_W-1:0] bank_nxt;
  logic [ROW_W-1:0] line_r;
  logic [ROW_W-1:0] line_nxt;
  logic [RES_W-1:0] line_res_r;
  logic [RES_W-1:0] line_res_nxt;
  logic [ROW_W-1:0] lines_left_r;
  logic [ROW_W-1:0] lines_left_nxt;
  logic at_start_r;
  logic at_start_nxt;
  logic [ROW_W-1:0] inner_r;
  logic [ROW_W-1:0] inner_nxt;
  logic [RES_W-1:0] inner_res_r;
  logic [RES_W-1:0] inner_res_nxt;
  logic [ROW_W-1:0] inner_left_r;
  logic [ROW_W-1:0] inner_left_nxt;
  logic which_r;
  logic which_nxt;
  logic [LOOK-1:0] mask_upper_r;
  logic [LOOK-1:0] mask_upper_nxt;
  logic [LOOK-1:0] mask_lower_r;
  logic [LOOK-1:0] mask_lower_nxt;
  logic done_upper_r;
  logic done_upper_nxt;
  logic done_lower_r;
  logic done_lower_nxt;
  logic [COL_W-1:0] first_inner_r;
  logic [COL_W-1:0] first_inner_nxt;
  logic [RES_W-1:0] first_res_r;
  logic [RES_W-1:0] first_res_nxt;
  logic [COL_W-1:0] first_left_r;
  logic [COL_W-1:0] first_left_nxt;
  logic first_which_r;
  logic first_which_nxt;

  logic emit;
  logic take;
  logic skip;
  logic emit_last;
  logic emit_empty;

  logic is_col;
  logic is_zigzag;
  logic down;
  logic five;
  logic one;
  logic [STEP_W-1:0] unit;

  assign is_col = (i_sweep.order == ORDER_COL);
  assign is_zigzag = (i_sweep.order == ORDER_ZIGZAG);
  assign down = i_sweep.down;
  assign five = i_table.tile5;
  assign one = i_sweep.one_per_wl;
  assign unit = is_zigzag ? STEP_W'(2) : STEP_W'(1);

  // Saturated count of what is left, 7 standing for 7 or more
  function automatic logic [2:0] few(input logic [ROW_W-1:0] count);
    return (|count[ROW_W-1:3]) ? 3'd7 : count[2:0];
  endfunction

  // Inner step along a row or a row pair
  logic [2:0] inner_few;
  logic done_upper_after;
  logic done_lower_after;
  logic same_col;
  logic [LOOK:1] step_upper;
  logic [LOOK:1] step_lower;
  logic [LOOK:1] step_row;
  logic [LOOK:1][RES_W-1:0] inner_res_at;
  logic inner_found;
  logic [STEP_W-1:0] inner_step;
  logic inner_lower;

  assign inner_few = few(inner_left_r);
  assign done_upper_after = done_upper_r || (one && !which_r);
  assign done_lower_after = done_lower_r || (one && which_r);

  always_comb begin
    logic [RES_W-1:0] res;
    for (int d = 1; d <= LOOK; d++) begin
      res = step_res(inner_res_r, down, 4'(d), five);
      inner_res_at[d] = res;
      step_upper[d] = (inner_few >= 3'(d)) && mask_upper_r[res] && !done_upper_after;
      step_lower[d] = (inner_few >= 3'(d)) && mask_lower_r[res] && !done_lower_after;
      step_row[d] = (inner_few >= 3'(d)) && mask_upper_r[res];
    end

    // Zigzag visits both rows of the pair in one column
    same_col = is_zigzag && (down ? (which_r && mask_upper_r[inner_res_r] && !done_upper_after)
        : (!which_r && mask_lower_r[inner_res_r] && !done_lower_after));

    inner_found = 1'b0;
    inner_step = '0;
    inner_lower = 1'b0;
    for (int d = LOOK; d >= 1; d--) begin
      if (is_col ? step_row[d] : (step_upper[d] || step_lower[d])) begin
        inner_found = 1'b1;
        inner_step  = STEP_W'(d);
        inner_lower = down ? step_lower[d] : !step_upper[d];
      end
    end
  end

  // Next lines, looked up in the sweep tables
  logic [2:0] lines_few;
  logic [LOOK-1:0] line_hit;
  logic [LOOK-1:0] has_upper;
  logic [LOOK-1:0] has_lower;
  logic [LOOK-1:0][2:0] upper_at;
  logic [LOOK-1:0][2:0] lower_at;
  logic [LOOK-1:0][KEY_W-1:0] upper_key;
  logic [LOOK-1:0][KEY_W-1:0] lower_key;
  logic [LOOK-1:0][RES_W-1:0] line_res_at;
  logic line_found;
  logic [2:0] line_pick;
  logic more_lines;

  assign lines_few  = few(lines_left_r);
  assign more_lines = (lines_few > 3'(LOOK));

  always_comb begin
    logic [1:0] distance;
    logic [1:0] low;
    logic in_line;
    logic near;
    logic far;
    logic upper_in;
    logic lower_in;
    logic [FIRST_W-1:0] first_upper;
    logic [FIRST_W-1:0] first_lower;
    logic [FIRST_W-1:0] first_row;

    for (int k = 0; k < LOOK; k++) begin
      distance = 2'(STEP_W'(k + 1) * unit);
      line_res_at[k] = step_res(line_res_r, down, 4'(STEP_W'(k + 1) * unit), five);
      low = down ? line_r[1:0] - distance : line_r[1:0] + distance;
      in_line = (lines_few >= 3'(k + 1));
      near = at_start_r && (k == 0);
      far = (lines_left_r == ROW_W'(k + 1));
      upper_in = in_line && (!near || i_table.near_upper_in) && (!far || i_table.far_upper_in);
      lower_in = in_line && is_zigzag && (!near || i_table.near_lower_in)
          && (!far || i_table.far_lower_in);
      upper_key[k] = row_key(five, line_res_at[k], low);
      lower_key[k] = row_key(five, step_res(line_res_at[k], 1'b0, 4'd1, five), {low[1], 1'b1});
      first_upper = i_table.first_col[upper_key[k]];
      first_lower = i_table.first_col[lower_key[k]];
      first_row = i_table.first_row[five?line_res_at[k] : RES_W'(low)];
      if (is_col) begin
        has_upper[k] = in_line && first_row[3];
        upper_at[k]  = first_row[2:0];
        has_lower[k] = 1'b0;
        lower_at[k]  = '0;
      end else begin
        has_upper[k] = upper_in && first_upper[3];
        upper_at[k]  = first_upper[2:0];
        has_lower[k] = lower_in && first_lower[3];
        lower_at[k]  = first_lower[2:0];
      end
      line_hit[k] = has_upper[k] || has_lower[k];
    end

    line_found = 1'b0;
    line_pick  = '0;
    for (int k = LOOK - 1; k >= 0; k--) begin
      if (line_hit[k]) begin
        line_found = 1'b1;
        line_pick  = 3'(k);
      end
    end
  end

  // Candidate lines and inner positions, added up in parallel
  logic [LOOK-1:0][ROW_W-1:0] line_at;
  logic [LOOK-1:0][ROW_W-1:0] lines_left_at;
  logic [ROW_W-1:0] line_skip;
  logic [LOOK:1][ROW_W-1:0] inner_at;
  logic [LOOK:1][ROW_W-1:0] inner_left_at;

  always_comb begin
    logic [ROW_W-1:0] distance;
    for (int k = 0; k < LOOK; k++) begin
      distance = ROW_W'(k + 1) * ROW_W'(unit);
      line_at[k] = down ? line_r - distance : line_r + distance;
      lines_left_at[k] = lines_left_r - ROW_W'(k + 1);
    end
    distance  = ROW_W'(LOOK) * ROW_W'(unit);
    line_skip = down ? line_r - distance : line_r + distance;
    for (int d = 1; d <= LOOK; d++) begin
      inner_at[d] = down ? inner_r - ROW_W'(d) : inner_r + ROW_W'(d);
      inner_left_at[d] = inner_left_r - ROW_W'(d);
    end
  end

  // First word of the picked line
  logic new_lower;
  logic [2:0] new_at;
  logic [ROW_W-1:0] new_inner;
  logic [RES_W-1:0] new_inner_res;
  logic [ROW_W-1:0] new_inner_left;
  logic [LOOK-1:0] new_mask_upper;
  logic [LOOK-1:0] new_mask_lower;

  always_comb begin
    logic [2:0] at_upper;
    logic [2:0] at_lower;
    at_upper = upper_at[line_pick];
    at_lower = lower_at[line_pick];

    // Going up the upper row leads in a column, going down the lower row
    if (down) begin
      new_lower = has_lower[line_pick] && (!has_upper[line_pick] || at_lower <= at_upper);
    end else begin
      new_lower = has_lower[line_pick] && (!has_upper[line_pick] || at_lower < at_upper);
    end
    new_at = new_lower ? at_lower : at_upper;

    new_inner = down ? i_table.inner_start - ROW_W'(new_at) : i_table.inner_start + ROW_W'(new_at);
    new_inner_res = i_table.inner_res_at[new_at];
    new_inner_left = i_table.inner_span - ROW_W'(new_at);
    if (is_col) begin
      new_mask_upper = i_table.row_mask[five ? line_res_at[line_pick]
          : RES_W'(line_at[line_pick][1:0])];
      new_mask_lower = '0;
    end else begin
      new_mask_upper = has_upper[line_pick] ? i_table.col_mask[upper_key[line_pick]] : '0;
      new_mask_lower = has_lower[line_pick] ? i_table.col_mask[lower_key[line_pick]] : '0;
    end
  end

  // Next state
  always_comb begin
    state_nxt = state_r;
    bank_nxt = bank_r;
    line_nxt = line_r;
    line_res_nxt = line_res_r;
    lines_left_nxt = lines_left_r;
    at_start_nxt = at_start_r;
    inner_nxt = inner_r;
    inner_res_nxt = inner_res_r;
    inner_left_nxt = inner_left_r;
    which_nxt = which_r;
    mask_upper_nxt = mask_upper_r;
    mask_lower_nxt = mask_lower_r;
    done_upper_nxt = done_upper_r;
    done_lower_nxt = done_lower_r;
    first_inner_nxt = first_inner_r;
    first_res_nxt = first_res_r;
    first_left_nxt = first_left_r;
    first_which_nxt = first_which_r;
    emit = 1'b0;
    emit_last = 1'b0;
    emit_empty = 1'b0;
    take = 1'b0;
    skip = 1'b0;

    unique case (state_r)
      WALK_IDLE: begin
        if (i_start) begin
          // Start one line before the first, so the lookup finds the first line
          state_nxt = WALK_SEEK;
          line_nxt = i_sweep.down ? i_table.line_start + ROW_W'(unit)
              : i_table.line_start - ROW_W'(unit);
          line_res_nxt = step_res(i_table.line_start_res, !i_sweep.down, unit, i_table.tile5);
          lines_left_nxt = i_sweep.rows_empty ? '0 : i_table.lines + ROW_W'(1);
          at_start_nxt = 1'b1;
        end
      end

      WALK_SEEK: begin
        if (line_found) begin
          take = 1'b1;
          state_nxt = WALK_EMIT;
        end else if (more_lines) begin
          skip = 1'b1;
        end else begin
          emit = 1'b1;
          emit_last = 1'b1;
          emit_empty = 1'b1;
          state_nxt = WALK_IDLE;
        end
      end

      WALK_EMIT: begin
        if (!is_col && (same_col || inner_found)) begin
          emit = 1'b1;
          done_upper_nxt = done_upper_after;
          done_lower_nxt = done_lower_after;
          if (same_col) begin
            which_nxt = !which_r;
          end else begin
            inner_nxt = inner_at[inner_step];
            inner_res_nxt = inner_res_at[inner_step];
            inner_left_nxt = inner_left_at[inner_step];
            which_nxt = inner_lower;
          end
        end else if (is_col && bank_r != i_sweep.bank_last) begin
          emit = 1'b1;
          bank_nxt = down ? bank_r - BANK_W'(1) : bank_r + BANK_W'(1);
        end else if (is_col && inner_found) begin
          emit = 1'b1;
          bank_nxt = i_sweep.bank_first;
          inner_nxt = inner_at[inner_step];
          inner_res_nxt = inner_res_at[inner_step];
          inner_left_nxt = inner_left_at[inner_step];
        end else if (!is_col && bank_r != i_sweep.bank_last) begin
          emit = 1'b1;
          bank_nxt = down ? bank_r - BANK_W'(1) : bank_r + BANK_W'(1);
          inner_nxt = ROW_W'(first_inner_r);
          inner_res_nxt = first_res_r;
          inner_left_nxt = ROW_W'(first_left_r);
          which_nxt = first_which_r;
          done_upper_nxt = 1'b0;
          done_lower_nxt = 1'b0;
        end else if (line_found) begin
          emit = 1'b1;
          take = 1'b1;
        end else if (more_lines) begin
          skip = 1'b1;
          state_nxt = WALK_HOLD;
        end else begin
          emit = 1'b1;
          emit_last = 1'b1;
          state_nxt = WALK_IDLE;
        end
      end

      WALK_HOLD: begin
        if (line_found) begin
          emit = 1'b1;
          take = 1'b1;
          state_nxt = WALK_EMIT;
        end else if (more_lines) begin
          skip = 1'b1;
        end else begin
          emit = 1'b1;
          emit_last = 1'b1;
          state_nxt = WALK_IDLE;
        end
      end

      default: state_nxt = WALK_IDLE;
    endcase

    // Take the picked line as the current one
    if (take) begin
      line_nxt = line_at[line_pick];
      line_res_nxt = line_res_at[line_pick];
      lines_left_nxt = lines_left_at[line_pick];
      at_start_nxt = 1'b0;
      bank_nxt = i_sweep.bank_first;
      inner_nxt = new_inner;
      inner_res_nxt = new_inner_res;
      inner_left_nxt = new_inner_left;
      which_nxt = new_lower;
      mask_upper_nxt = new_mask_upper;
      mask_lower_nxt = new_mask_lower;
      done_upper_nxt = 1'b0;
      done_lower_nxt = 1'b0;
      first_inner_nxt = new_inner[COL_W-1:0];
      first_res_nxt = new_inner_res;
      first_left_nxt = new_inner_left[COL_W-1:0];
      first_which_nxt = new_lower;
    end

    // Move the base of the lookup five lines on
    if (skip) begin
      line_nxt = line_skip;
      line_res_nxt = step_res(line_res_r, down, STEP_W'(LOOK) * unit, five);
      lines_left_nxt = lines_left_r - ROW_W'(LOOK);
      at_start_nxt = 1'b0;
    end
  end

  // State registers, held while the token stages are stalled
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r <= WALK_IDLE;
    end else if (i_flush) begin
      state_r <= WALK_IDLE;
    end else if (i_adv || state_r == WALK_IDLE) begin
      state_r <= state_nxt;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_r <= '0;
      line_r <= '0;
      line_res_r <= '0;
      lines_left_r <= '0;
      at_start_r <= 1'b0;
      inner_r <= '0;
      inner_res_r <= '0;
      inner_left_r <= '0;
      which_r <= 1'b0;
      mask_upper_r <= '0;
      mask_lower_r <= '0;
      done_upper_r <= 1'b0;
      done_lower_r <= 1'b0;
      first_inner_r <= '0;
      first_res_r <= '0;
      first_left_r <= '0;
      first_which_r <= 1'b0;
    end else if (i_adv || state_r == WALK_IDLE) begin
      bank_r <= bank_nxt;
      line_r <= line_nxt;
      line_res_r <= line_res_nxt;
      lines_left_r <= lines_left_nxt;
      at_start_r <= at_start_nxt;
      inner_r <= inner_nxt;
      inner_res_r <= inner_res_nxt;
      inner_left_r <= inner_left_nxt;
      which_r <= which_nxt;
      mask_upper_r <= mask_upper_nxt;
      mask_lower_r <= mask_lower_nxt;
      done_upper_r <= done_upper_nxt;
      done_lower_r <= done_lower_nxt;
      first_inner_r <= first_inner_nxt;
      first_res_r <= first_res_nxt;
      first_left_r <= first_left_nxt;
      first_which_r <= first_which_nxt;
    end
  end

  // Position of the current word
  always_comb begin
    o_pos.bank  = bank_r;
    o_pos.last  = emit_last;
    o_pos.empty = emit_empty;
    // Only the seek state emits the fallback word, so select it by state
    if (state_r == WALK_SEEK) begin
      o_pos.bank  = i_sweep.bank_first;
      o_pos.prow  = i_sweep.fallback_row;
      o_pos.pcol  = i_sweep.fallback_col;
      o_pos.prow5 = i_sweep.fallback_row5;
      o_pos.pcol5 = i_sweep.fallback_col5;
    end else if (is_col) begin
      o_pos.prow  = inner_r;
      o_pos.pcol  = line_r[COL_W-1:0];
      o_pos.prow5 = inner_res_r;
      o_pos.pcol5 = line_res_r;
    end else begin
      o_pos.prow  = {line_r[ROW_W-1:1], line_r[0] | which_r};
      o_pos.pcol  = inner_r[COL_W-1:0];
      o_pos.prow5 = which_r ? step_res(line_res_r, 1'b0, 4'd1, five) : line_res_r;
      o_pos.pcol5 = inner_res_r;
    end
  end

  assign o_pos_valid = emit && i_adv && !i_flush;
  assign o_busy = (state_r != WALK_IDLE);

`ifndef SYNTHESIS
  // A sweep starts only when the walker is idle
  assert property (@(posedge clk) disable iff (!rst_n) i_start |-> state_r == WALK_IDLE);

  // The walk ends with a last position
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_r != WALK_IDLE) && !i_flush && i_adv && (state_nxt == WALK_IDLE) |-> o_pos_valid
      && o_pos.last);
`endif

endmodule
