// Topological address generator

module aq_agen
  import aq_pkg::*;
  import aq_agen_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    // Geometry, scrambles and the folded flag are read from the configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t      i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      i_flush,
    input  logic      i_sweep_valid,
    output logic      o_sweep_ready,
    input  sweep_t    i_sweep,
    output logic      o_tok_valid,
    input  logic      i_tok_ready,
    output addr_tok_t o_tok
);

  logic                                    adv;
  logic                                    running_r;
  logic                                    take_sweep;
  logic                                    load_valid_r;
  sweep_t                                  load_r;
  logic                                    start_r;
  logic                                    table_valid_r;
  logic                                    base_valid_r;
  logic        [      3:0]                 row_pass_r;
  logic        [ LOOK-1:0][      LOOK-1:0] tile_pass_r;
  logic        [      3:0][           3:0] cell_pass_r;
  agen_table_t                             table_r;
  agen_table_t                             table_nxt;
  agen_sweep_t                             sweep_r;
  agen_sweep_t                             sweep_nxt;
  logic                                    walk_busy;
  logic                                    pos_valid;
  walk_pos_t                               pos;
  logic                                    tok_valid_r;
  addr_tok_t                               tok_r;
  addr_tok_t                               tok_nxt;
  logic        [ROW_W-1:0]                 tok_row_max_r;
  logic        [ROW_W-1:0]                 conj_prow;
  logic                                    out_valid_r;
  addr_tok_t                               out_r;
  logic        [ROW_W-1:0][ROW_PERM_W-1:0] row_from_r;
  logic        [ROW_W-1:0]                 row_used_r;
  logic        [ROW_W-1:0]                 row_flip_r;
  logic        [ROW_W-1:0]                 row_bit0_r;
  logic        [COL_W-1:0][COL_PERM_W-1:0] col_from_r;
  logic        [COL_W-1:0]                 col_used_r;
  logic        [COL_W-1:0]                 col_flip_r;
  logic        [ROW_W-1:0]                 setup_prow;
  logic        [ROW_W-1:0]                 first_tc_row_r;
  logic        [ROW_W-1:0]                 last_tc_row_r;
  logic        [ROW_W-1:0]                 tok_row;
  logic        [ROW_W-1:0]                 row_max_r;
  logic        [COL_W-1:0]                 col_max_r;
  logic        [ROW_W-1:0]                 half_r;

  // Register the geometry and the inverse scrambles, since the configuration is static while
  // the engine is busy. Each logical address bit keeps the physical bit that feeds it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_from_r <= '0;
      row_used_r <= '0;
      row_flip_r <= '0;
      row_bit0_r <= '0;
      row_max_r  <= '0;
      col_max_r  <= '0;
      half_r     <= '0;
      col_from_r <= '0;
      col_used_r <= '0;
      col_flip_r <= '0;
    end else begin
      for (int j = 0; j < ROW_W; j++) begin
        row_from_r[j] <= '0;
        row_used_r[j] <= (j < int'(i_cfg.row_bits));
        row_bit0_r[j] <= 1'b0;
        for (int i = 0; i < ROW_W; i++) begin
          if ((i < int'(i_cfg.row_bits)) && (i_cfg.scramble.row_perm[i] == ROW_PERM_W'(j))) begin
            row_from_r[j] <= ROW_PERM_W'(i);
            row_bit0_r[j] <= (i == 0);
          end
        end
      end
      for (int i = 0; i < ROW_W; i++) begin
        row_flip_r[i] <= (i < int'(i_cfg.row_bits)) && i_cfg.scramble.row_xor[i];
        row_max_r[i]  <= (i < int'(i_cfg.row_bits));
        half_r[i]     <= (i + 1 == int'(i_cfg.row_bits));
      end
      for (int i = 0; i < COL_W; i++) begin
        col_max_r[i] <= (i < int'(i_cfg.col_bits));
      end
      for (int j = 0; j < COL_W; j++) begin
        col_from_r[j] <= '0;
        col_used_r[j] <= (j < int'(i_cfg.col_bits));
        for (int i = 0; i < COL_W; i++) begin
          if ((i < int'(i_cfg.col_bits)) && (i_cfg.scramble.col_perm[i] == COL_PERM_W'(j))) begin
            col_from_r[j] <= COL_PERM_W'(i);
          end
        end
      end
      for (int i = 0; i < COL_W; i++) begin
        col_flip_r[i] <= (i < int'(i_cfg.col_bits)) && i_cfg.scramble.col_xor[i];
      end
    end
  end

  function automatic logic [ROW_W-1:0] logical_row(input logic [ROW_W-1:0] prow);
    logic [ROW_W-1:0] flipped;
    logic [ROW_W-1:0] row;
    flipped = prow ^ row_flip_r;
    for (int j = 0; j < ROW_W; j++) begin
      row[j] = row_used_r[j] && flipped[row_from_r[j]];
    end
    return row;
  endfunction

  function automatic logic [COL_W-1:0] logical_col(input logic [COL_W-1:0] pcol);
    logic [COL_W-1:0] flipped;
    logic [COL_W-1:0] col;
    flipped = pcol ^ col_flip_r;
    for (int j = 0; j < COL_W; j++) begin
      col[j] = col_used_r[j] && flipped[col_from_r[j]];
    end
    return col;
  endfunction

  // Token pipeline advance
  assign adv = !out_valid_r || i_tok_ready;

  // Take a sweep, never while in reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_r <= 1'b0;
    end else begin
      running_r <= 1'b1;
    end
  end

  assign o_sweep_ready = running_r && !load_valid_r && !table_valid_r && !base_valid_r && !start_r
      && !walk_busy && !i_flush;
  assign take_sweep = i_sweep_valid && o_sweep_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_valid_r <= 1'b0;
      table_valid_r <= 1'b0;
      base_valid_r <= 1'b0;
      start_r <= 1'b0;
    end else if (i_flush) begin
      load_valid_r <= 1'b0;
      table_valid_r <= 1'b0;
      base_valid_r <= 1'b0;
      start_r <= 1'b0;
    end else begin
      load_valid_r <= take_sweep;
      table_valid_r <= load_valid_r;
      base_valid_r <= table_valid_r;
      start_r <= base_valid_r;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_r <= '0;
    end else if (take_sweep) begin
      load_r <= i_sweep;
    end
  end

  // Derive the walk bounds
  always_comb begin
    logic [ROW_W-1:0] low;
    logic [ROW_W-1:0] high;
    row_range_t rows;

    rows = selected_rows(
      load_r.sel,
      load_r.sel_arg[3:2],
      load_r.changed_class[1],
      row_max_r,
      half_r,
      load_r.row_lo,
      load_r.row_hi
    );
    low = rows.low;
    high = rows.high;

    sweep_nxt.order = load_r.order;
    sweep_nxt.down = load_r.down;
    sweep_nxt.sel = load_r.sel;
    sweep_nxt.sel_arg = load_r.sel_arg;
    sweep_nxt.changed = load_r.changed_class;
    sweep_nxt.class_fn = load_r.class_fn;
    sweep_nxt.folded = i_cfg.folded;
    sweep_nxt.one_per_wl = (load_r.sel == SEL_ONE_PER_WL);
    sweep_nxt.tc_type = load_r.changed_class[1];
    sweep_nxt.bank_first = load_r.down ? load_r.bank_hi : load_r.bank_lo;
    sweep_nxt.bank_last = load_r.down ? load_r.bank_lo : load_r.bank_hi;
    sweep_nxt.row_lo = low;
    sweep_nxt.row_hi = high;
    sweep_nxt.col_lo = load_r.col_lo;
    sweep_nxt.col_hi = load_r.col_hi;
    sweep_nxt.row_lo5 = mod5(low);
    sweep_nxt.row_hi5 = mod5(high);
    sweep_nxt.col_lo5 = mod5(ROW_W'(load_r.col_lo));
    sweep_nxt.col_hi5 = mod5(ROW_W'(load_r.col_hi));
    sweep_nxt.rows_empty = (low > high);
    sweep_nxt.row_max = row_max_r;
    sweep_nxt.col_max = col_max_r;
    sweep_nxt.half = half_r;
    sweep_nxt.first_tc = first_tc_row(row_max_r, load_r.changed_class[1]);
    sweep_nxt.last_tc = last_tc_row(row_max_r, load_r.changed_class[1]);
    sweep_nxt.fallback_row = load_r.down ? load_r.row_hi : load_r.row_lo;
    sweep_nxt.fallback_col = load_r.down ? load_r.col_hi : load_r.col_lo;
    sweep_nxt.fallback_row5 = mod5(sweep_nxt.fallback_row);
    sweep_nxt.fallback_col5 = mod5(ROW_W'(sweep_nxt.fallback_col));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_r <= '0;
    end else if (load_valid_r) begin
      sweep_r <= sweep_nxt;
    end
  end

  // Selection of every residue pair
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_pass_r  <= '0;
      tile_pass_r <= '0;
      cell_pass_r <= '0;
    end else if (table_valid_r) begin
      for (int r = 0; r < 4; r++) begin
        row_pass_r[r] <= row_selected(sweep_r, 2'(r));
        for (int c = 0; c < 4; c++) begin
          cell_pass_r[r][c] <= cell_selected(sweep_r, '0, 2'(r), '0, 2'(c));
        end
      end
      for (int r = 0; r < LOOK; r++) begin
        for (int c = 0; c < LOOK; c++) begin
          tile_pass_r[r][c] <= cell_selected(sweep_r, RES_W'(r), '0, RES_W'(c), '0);
        end
      end
    end
  end

  // Walk tables: masks, first words and line counts
  always_comb begin
    logic five;
    logic down;
    logic [RES_W-1:0] res;
    logic [3:0] col_width;
    logic [3:0] row_width;
    logic [ROW_W-1:0] row_start;
    logic [ROW_W-1:0] pair_start;
    logic [ROW_W-1:0] pair_end;

    five = (sweep_r.class_fn == CFN_TILE5);
    down = sweep_r.down;
    table_nxt = '0;
    table_nxt.tile5 = five;

    // Column mask of every row key, row mask of every column key
    for (int key = 0; key < KEYS; key++) begin
      for (int j = 0; j < LOOK; j++) begin
        if (five) begin
          table_nxt.col_mask[key][j] = row_pass_r[key%4] && tile_pass_r[key/4][j];
        end else if (key < 4 && j < 4) begin
          table_nxt.col_mask[key][j] = row_pass_r[key] && cell_pass_r[key][j];
        end
      end
    end
    for (int key = 0; key < LOOK; key++) begin
      for (int j = 0; j < LOOK; j++) begin
        if (five) begin
          table_nxt.row_mask[key][j] = tile_pass_r[j][key];
        end else if (key < 4 && j < 4) begin
          table_nxt.row_mask[key][j] = row_pass_r[j] && cell_pass_r[j][key];
        end
      end
    end

    // Residues of the starting points, of period 5 or 4
    table_nxt.col_start_res = five ? (down ? sweep_r.col_hi5 : sweep_r.col_lo5)
        : RES_W'(down ? sweep_r.col_hi[1:0] : sweep_r.col_lo[1:0]);
    table_nxt.col_end_res = five ? (down ? sweep_r.col_lo5 : sweep_r.col_hi5)
        : RES_W'(down ? sweep_r.col_lo[1:0] : sweep_r.col_hi[1:0]);
    table_nxt.row_start_res = five ? (down ? sweep_r.row_hi5 : sweep_r.row_lo5)
        : RES_W'(down ? sweep_r.row_hi[1:0] : sweep_r.row_lo[1:0]);
    col_width = (sweep_r.col_hi - sweep_r.col_lo > COL_W'(7)) ? 4'd7
        : 4'(sweep_r.col_hi - sweep_r.col_lo);
    row_width = (sweep_r.row_hi - sweep_r.row_lo > ROW_W'(7)) ? 4'd7
        : 4'(sweep_r.row_hi - sweep_r.row_lo);

    // First selected column of a row from the starting end, and from the far end
    for (int key = 0; key < KEYS; key++) begin
      table_nxt.last_off[key] = '0;
      for (int e = LOOK - 1; e >= 0; e--) begin
        res = step_res(table_nxt.col_start_res, down, 4'(e), five);
        if (col_width >= 4'(e) && table_nxt.col_mask[key][res]) begin
          table_nxt.first_col[key] = {1'b1, 3'(e)};
        end
        res = step_res(table_nxt.col_end_res, !down, 4'(e), five);
        if (col_width >= 4'(e) && table_nxt.col_mask[key][res]) begin
          table_nxt.last_off[key] = 3'(e);
        end
      end
    end

    // First selected row of a column from the starting end
    row_start = down ? sweep_r.row_hi : sweep_r.row_lo;
    for (int key = 0; key < LOOK; key++) begin
      for (int e = LOOK - 1; e >= 0; e--) begin
        res = step_res(table_nxt.row_start_res, down, 4'(e), five);
        if (row_width >= 4'(e) && table_nxt.row_mask[key][res]) begin
          table_nxt.first_row[key] = {1'b1, 3'(e)};
        end
      end
    end
    // Start of the inner walk, which the walker offsets by the first selected word
    if (sweep_r.order == ORDER_COL) begin
      table_nxt.inner_start = row_start;
      table_nxt.inner_span  = sweep_r.row_hi - sweep_r.row_lo;
    end else begin
      table_nxt.inner_start = ROW_W'(down ? sweep_r.col_hi : sweep_r.col_lo);
      table_nxt.inner_span  = ROW_W'(sweep_r.col_hi - sweep_r.col_lo);
    end
    for (int e = 0; e < LOOK; e++) begin
      table_nxt.inner_res_at[e] = step_res(
        (sweep_r.order == ORDER_COL) ? table_nxt.row_start_res : table_nxt.col_start_res,
        down,
        4'(e),
        five
      );
    end

    // Lines of the sweep and the rows of its first and last row pair
    pair_start = {row_start[ROW_W-1:1], 1'b0};
    pair_end = {(down ? sweep_r.row_lo[ROW_W-1:1] : sweep_r.row_hi[ROW_W-1:1]), 1'b0};
    table_nxt.near_upper_in = 1'b1;
    table_nxt.near_lower_in = 1'b1;
    table_nxt.far_upper_in = 1'b1;
    table_nxt.far_lower_in = 1'b1;
    unique case (sweep_r.order)
      ORDER_COL: begin
        table_nxt.line_start = ROW_W'(down ? sweep_r.col_hi : sweep_r.col_lo);
        table_nxt.line_start_res = table_nxt.col_start_res;
        table_nxt.lines = ROW_W'(sweep_r.col_hi - sweep_r.col_lo);
      end
      ORDER_ZIGZAG: begin
        table_nxt.line_start = pair_start;
        table_nxt.line_start_res = five ? step5(table_nxt.row_start_res, 1'b1, 4'(row_start[0])) :
            RES_W'({row_start[1], 1'b0});
        table_nxt.lines = (sweep_r.row_hi >> 1) - (sweep_r.row_lo >> 1);
        table_nxt.near_upper_in = (pair_start >= sweep_r.row_lo) && (pair_start <= sweep_r.row_hi);
        table_nxt.near_lower_in = (pair_start + ROW_W'(1) >= sweep_r.row_lo)
            && (pair_start + ROW_W'(1) <= sweep_r.row_hi);
        table_nxt.far_upper_in = (pair_end >= sweep_r.row_lo) && (pair_end <= sweep_r.row_hi);
        table_nxt.far_lower_in = (pair_end + ROW_W'(1) >= sweep_r.row_lo)
            && (pair_end + ROW_W'(1) <= sweep_r.row_hi);
      end
      default: begin
        table_nxt.line_start = row_start;
        table_nxt.line_start_res = table_nxt.row_start_res;
        table_nxt.lines = sweep_r.row_hi - sweep_r.row_lo;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_r <= '0;
    end else if (base_valid_r) begin
      table_r <= table_nxt;
    end
  end

  // Map the two dummy word lines of the sweep, one a cycle
  assign setup_prow = table_valid_r ? sweep_r.first_tc : sweep_r.last_tc;

  always_ff @(posedge clk) begin
    if (table_valid_r) begin
      first_tc_row_r <= logical_row(setup_prow);
    end
    if (base_valid_r) begin
      last_tc_row_r <= logical_row(setup_prow);
    end
  end

  // Walk the physical space
  aq_agen_walk u_walk (
      .clk        (clk),
      .rst_n      (rst_n),
      .i_flush    (i_flush),
      .i_start    (start_r),
      .i_sweep    (sweep_r),
      .i_table    (table_r),
      .i_adv      (adv),
      .o_busy     (walk_busy),
      .o_pos_valid(pos_valid),
      .o_pos      (pos)
  );

  // Class, targets and events of the word
  always_comb begin
    logic [ROW_W-1:0] prow;
    logic [COL_W-1:0] pcol;
    logic [KEY_W-1:0] key;
    logic [COL_W-1:0] first;
    logic [COL_W-1:0] last;
    logic upper_half;

    prow = pos.prow;
    pcol = pos.pcol;
    upper_half = |(prow & sweep_r.half);

    tok_nxt.bank = pos.bank;
    tok_nxt.prow = prow;
    tok_nxt.pcol = pcol;
    tok_nxt.row = prow;
    tok_nxt.col = pcol;
    tok_nxt.cell_class =
        class_of(sweep_r.class_fn, sweep_r.folded, pos.prow5, prow[1:0], pos.pcol5, pcol[1:0]);

    // Targets
    tok_nxt.dummy_prow = upper_half ? sweep_r.first_tc : sweep_r.last_tc;
    tok_nxt.adj_prow = (prow ^ ROW_W'(1)) & sweep_r.row_max;
    tok_nxt.dummy_row = upper_half ? first_tc_row_r : last_tc_row_r;
    tok_nxt.conj_prow = '0;
    tok_nxt.conj_row = '0;
    tok_nxt.adj_row = '0;

    // First and last selected column of the row in visiting order
    key = row_key(table_r.tile5, pos.prow5, prow[1:0]);
    first = sweep_r.down ? sweep_r.col_hi - COL_W'(table_r.first_col[key][2:0])
        : sweep_r.col_lo + COL_W'(table_r.first_col[key][2:0]);
    last = sweep_r.down ? sweep_r.col_lo + COL_W'(table_r.last_off[key])
        : sweep_r.col_hi - COL_W'(table_r.last_off[key]);

    // Events
    tok_nxt.events.wl_first = sweep_r.one_per_wl || (pcol == first);
    tok_nxt.events.wl_last = sweep_r.one_per_wl || (pcol == last);
    tok_nxt.events.array_edge = (prow == '0) || (prow == sweep_r.row_max) || (pcol == '0)
        || (pcol == sweep_r.col_max);
    tok_nxt.events.sweep_last = pos.last;
    tok_nxt.events.upper_half = upper_half;
    tok_nxt.empty = pos.empty;
    if (pos.empty) begin
      tok_nxt.events = '0;
      tok_nxt.events.sweep_last = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tok_valid_r <= 1'b0;
      out_valid_r <= 1'b0;
    end else if (i_flush) begin
      tok_valid_r <= 1'b0;
      out_valid_r <= 1'b0;
    end else if (adv) begin
      tok_valid_r <= pos_valid;
      out_valid_r <= tok_valid_r;
    end
  end

  // The next sweep can be loaded while a stalled token waits here, so the row limit of the
  // token's own sweep is kept beside it.
  always_ff @(posedge clk) begin
    if (adv && pos_valid) begin
      tok_r <= tok_nxt;
      tok_row_max_r <= sweep_r.row_max;
    end
  end

  // Find the conjugate row one stage after the walk
  // Its adder and limit compare would otherwise follow the walker's position mux.
  always_comb begin
    logic [ROW_W-1:0] prow;
    prow = tok_r.prow;
    if (prow[0]) begin
      conj_prow = (prow + ROW_W'(3) <= tok_row_max_r && prow + ROW_W'(3) > prow) ?
          prow + ROW_W'(3) : prow ^ ROW_W'(1);
    end else begin
      conj_prow = (prow >= ROW_W'(3)) ? prow - ROW_W'(3) : prow ^ ROW_W'(1);
    end
    conj_prow = conj_prow & tok_row_max_r;
  end

  // Logical addresses through the inverse scrambles
  // The adjoining row differs in physical bit 0 only, so its logical row differs in one bit.
  assign tok_row = logical_row(tok_r.prow);

  always_ff @(posedge clk) begin
    if (adv && tok_valid_r) begin
      out_r <= tok_r;
      out_r.row <= tok_row;
      out_r.col <= logical_col(tok_r.pcol);
      out_r.conj_prow <= conj_prow;
      out_r.conj_row <= logical_row(conj_prow);
      out_r.adj_row <= tok_row ^ row_bit0_r;
    end
  end

  assign o_tok_valid = out_valid_r;
  assign o_tok = out_r;

`ifndef SYNTHESIS
  // Output holds while stalled
  assert property (@(posedge clk) disable iff (!rst_n)
      o_tok_valid && !i_tok_ready && !i_flush |=> o_tok_valid && $stable(
      o_tok
  ));

  // Nothing leaves in the cycle after a flush
  assert property (@(posedge clk) disable iff (!rst_n) i_flush |=> !o_tok_valid);

  // A sweep is never taken while one is being walked
  assert property (@(posedge clk) disable iff (!rst_n) take_sweep |-> !walk_busy);
`endif

endmodule
