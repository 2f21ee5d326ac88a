// Address generator testbench

module tb_agen;
  import aq_pkg::*;

  localparam int unsigned SEED = 32'h5eed_a6e0;
  localparam int unsigned SWEEPS = 1500;
  localparam sel_e SPARSE_SEL[3] = '{SEL_ONE_PER_WL, SEL_HALF_LOWER, SEL_WL_TC};
  localparam int unsigned FIRST_LATENCY = 8;
  localparam int unsigned READY_LIMIT = 20_000;

  logic      clk = 1'b0;
  logic      rst_n;
  cfg_t      cfg;
  logic      flush;
  logic      sweep_valid;
  logic      sweep_ready;
  sweep_t    sweep;
  logic      tok_valid;
  logic      tok_ready;
  addr_tok_t tok;

  int        passed = 0;
  int        failed = 0;
  int        cycle = 0;

  always #5 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  aq_agen u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_cfg        (cfg),
      .i_flush      (flush),
      .i_sweep_valid(sweep_valid),
      .o_sweep_ready(sweep_ready),
      .i_sweep      (sweep),
      .o_tok_valid  (tok_valid),
      .i_tok_ready  (tok_ready),
      .o_tok        (tok)
  );

  // Record a check
  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endfunction

  // Reference model, written from the topology document

  int unsigned rows;
  int unsigned cols;
  int unsigned row_of_prow[int unsigned];
  int unsigned col_of_pcol[int unsigned];

  function automatic int unsigned scramble_row(input int unsigned row);
    int unsigned prow = 0;
    for (int i = 0; i < int'(cfg.row_bits); i++) begin
      prow |= (((row >> cfg.scramble.row_perm[i]) & 1) ^ cfg.scramble.row_xor[i]) << i;
    end
    return prow;
  endfunction

  function automatic int unsigned scramble_col(input int unsigned col);
    int unsigned pcol = 0;
    for (int i = 0; i < int'(cfg.col_bits); i++) begin
      pcol |= (((col >> cfg.scramble.col_perm[i]) & 1) ^ cfg.scramble.col_xor[i]) << i;
    end
    return pcol;
  endfunction

  // Invert the forward scrambles by table
  function automatic void build_maps();
    rows = 1 << cfg.row_bits;
    cols = 1 << cfg.col_bits;
    row_of_prow.delete();
    col_of_pcol.delete();
    for (int unsigned r = 0; r < rows; r++) row_of_prow[scramble_row(r)] = r;
    for (int unsigned c = 0; c < cols; c++) col_of_pcol[scramble_col(c)] = c;
  endfunction

  function automatic int unsigned class_at(input class_fn_e fn, input int unsigned pr,
                                           input int unsigned pc);
    int unsigned tile_map[5] = '{3, 1, 0, 2, 4};
    int unsigned a0 = pr & 1, a1 = (pr >> 1) & 1, b0 = pc & 1, b1 = (pc >> 1) & 1;
    case (fn)
      CFN_NONE: return 0;
      CFN_TILE5: return tile_map[(2*pr+pc)%5];
      CFN_TWO_GROUP, CFN_NLTF: return 4 * (a0 ^ b0) + 2 * a0 + (a1 ^ b1);
      CFN_DELTA: return 2 * a1 + (b0 ^ (1 - (a1 ^ a0)));
      CFN_CHECKER: return a0 ^ b0;
      CFN_ROW_STRIPE: return a0;
      CFN_COL_STRIPE: return b0;
      CFN_RES_OPEN: begin
        // Group of the level on the sense amplifier, complemented on a folded 2-3 word line
        int unsigned level = a0 ^ b0 ^ (cfg.folded ? a1 : 0);
        return 2 * a0 + level;
      end
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned first_tc(input sweep_t s);
    return (2 * ((s.changed_class >> 1) & 1)) % rows;
  endfunction

  function automatic int unsigned last_tc(input sweep_t s);
    int unsigned t = (s.changed_class >> 1) & 1;
    return ((t == 1) ? rows - 1 : rows - 3) % rows;
  endfunction

  function automatic bit selected(input sweep_t s, input int unsigned pr, input int unsigned pc);
    int unsigned cls = class_at(s.class_fn, pr, pc);
    int unsigned t = (s.changed_class >> 1) & 1;
    bit tc_row = (((pr >> 1) & 1) == t);
    int unsigned row_filter = s.sel_arg >> 2;
    int unsigned cell_filter = s.sel_arg & 3;
    bit row_ok = 1;
    bit cell_ok = 1;
    case (s.sel)
      SEL_ALL: return 1;
      SEL_CLASS: return cls == s.sel_arg;
      SEL_CLASS_CHANGED: return cls == s.changed_class;
      SEL_GROUP: return (cls >> 2) == (s.sel_arg & 3);
      SEL_CHANGED_BASES:
      return (cls == s.changed_class) || (((cls >> 2) & 1) != ((s.changed_class >> 2) & 1));
      default: ;
    endcase
    case (s.sel)
      SEL_WL_TC, SEL_WL_NON_TC: begin
        row_ok = (tc_row == (s.sel == SEL_WL_TC));
        if (row_filter == 1) row_ok &= (pr % 2 == 0);
        if (row_filter == 2) row_ok &= (pr % 2 == 1);
      end
      SEL_HALF_UPPER, SEL_HALF_LOWER, SEL_ONE_PER_WL: begin
        if (s.sel == SEL_HALF_UPPER) row_ok = (pr >= rows / 2);
        if (s.sel == SEL_HALF_LOWER) row_ok = (pr < rows / 2);
        if (row_filter == 1) row_ok &= tc_row;
        if (row_filter == 2) row_ok &= !tc_row;
        if (row_filter == 3) row_ok &= tc_row && (pr % 2 == 1);
      end
      SEL_WL_FIRST_TC: begin
        row_ok = (pr == first_tc(s)) || (row_filter == 1 && pr == first_tc(s) + 1);
      end
      SEL_WL_LAST_TC: begin
        row_ok = (pr == last_tc(s)) || (row_filter == 1 && pr + 1 == last_tc(s));
      end
      default: ;
    endcase
    if (cell_filter == 1) cell_ok = (cls == s.changed_class);
    if (cell_filter == 2) cell_ok = (cls == (s.changed_class ^ 1));
    return row_ok && cell_ok;
  endfunction

  typedef struct {
    int unsigned bank;
    int unsigned pr;
    int unsigned pc;
  } word_t;

  // Visiting sequence of the selected words
  function automatic void expect_words(input sweep_t s, ref word_t words[$]);
    word_t all[$];
    word_t kept[$];
    bit seen[string];
    all.delete();
    case (s.order)
      ORDER_ROW:
      for (int pr = s.row_lo; pr <= s.row_hi; pr++)
      for (int b = s.bank_lo; b <= s.bank_hi; b++)
      for (int pc = s.col_lo; pc <= s.col_hi; pc++) all.push_back('{b, pr, pc});
      ORDER_COL:
      for (int pc = s.col_lo; pc <= s.col_hi; pc++)
      for (int pr = s.row_lo; pr <= s.row_hi; pr++)
      for (int b = s.bank_lo; b <= s.bank_hi; b++) all.push_back('{b, pr, pc});
      default:
      for (int k = s.row_lo / 2; k <= s.row_hi / 2; k++)
      for (int b = s.bank_lo; b <= s.bank_hi; b++)
      for (int pc = s.col_lo; pc <= s.col_hi; pc++)
      for (int pr = 2 * k; pr <= 2 * k + 1; pr++)
      if (pr >= s.row_lo && pr <= s.row_hi) all.push_back('{b, pr, pc});
    endcase
    kept.delete();
    foreach (all[i]) if (selected(s, all[i].pr, all[i].pc)) kept.push_back(all[i]);
    if (s.down) kept.reverse();
    words.delete();
    foreach (kept[i]) begin
      string key = $sformatf("%0d_%0d", kept[i].bank, kept[i].pr);
      if (s.sel == SEL_ONE_PER_WL && seen.exists(key)) continue;
      seen[key] = 1;
      words.push_back(kept[i]);
    end
  endfunction

  function automatic void expect_tokens(input sweep_t s, ref addr_tok_t tokens[$]);
    word_t words[$];
    int first_of[string];
    int last_of[string];
    addr_tok_t t;
    int unsigned conj;
    expect_words(s, words);
    tokens.delete();

    // Empty sweep gives one token for the first word as if every word were selected
    if (words.size() == 0) begin
      word_t w = s.down ? '{s.bank_hi, s.row_hi, s.col_hi} : '{s.bank_lo, s.row_lo, s.col_lo};
      words.push_back(w);
    end

    foreach (words[i]) begin
      string key = $sformatf("%0d_%0d", words[i].bank, words[i].pr);
      if (!first_of.exists(key)) first_of[key] = i;
      last_of[key] = i;
    end

    foreach (words[i]) begin
      int unsigned pr = words[i].pr;
      int unsigned pc = words[i].pc;
      string key = $sformatf("%0d_%0d", words[i].bank, pr);
      t = '0;
      t.bank = words[i].bank;
      t.prow = pr;
      t.pcol = pc;
      t.row = row_of_prow[pr];
      t.col = col_of_pcol[pc];
      t.cell_class = class_at(s.class_fn, pr, pc);
      t.dummy_prow = (pr >= rows / 2) ? first_tc(s) : last_tc(s);
      t.adj_prow = (pr ^ 1) % rows;
      if (pr % 2 == 1) conj = (pr + 3 <= rows - 1) ? pr + 3 : pr ^ 1;
      else conj = (pr >= 3) ? pr - 3 : pr ^ 1;
      t.conj_prow = conj % rows;
      t.dummy_row = row_of_prow[t.dummy_prow];
      t.adj_row = row_of_prow[t.adj_prow];
      t.conj_row = row_of_prow[t.conj_prow];
      t.events.wl_first = (first_of[key] == i);
      t.events.wl_last = (last_of[key] == i);
      t.events.array_edge = (pr == 0) || (pr == rows - 1) || (pc == 0) || (pc == cols - 1);
      t.events.upper_half = (pr >= rows / 2);
      t.events.sweep_last = (i == words.size() - 1);
      tokens.push_back(t);
    end
    if (expect_empty(s)) begin
      tokens[0].empty = 1'b1;
      tokens[0].events = '0;
      tokens[0].events.sweep_last = 1;
    end
  endfunction

  function automatic bit expect_empty(input sweep_t s);
    word_t words[$];
    expect_words(s, words);
    return words.size() == 0;
  endfunction

  // Stimulus

  function automatic void random_cfg();
    int unsigned order[ROW_W];
    cfg = '0;
    cfg.row_bits = ROW_BITS_W'($urandom_range(1, 7));
    if ($urandom_range(0, 3) == 0) cfg.row_bits = ROW_BITS_W'($urandom_range(15, 17));
    cfg.col_bits = COL_BITS_W'($urandom_range(0, 5));
    cfg.banks_m1 = BANK_W'($urandom_range(0, 3));
    cfg.folded   = 1'($urandom_range(0, 1));
    foreach (order[i]) order[i] = i;
    for (int i = int'(cfg.row_bits) - 1; i > 0; i--) begin
      int j = $urandom_range(0, i);
      int unsigned tmp = order[i];
      order[i] = order[j];
      order[j] = tmp;
    end
    for (int i = 0; i < int'(cfg.row_bits); i++) begin
      cfg.scramble.row_perm[i] = ROW_PERM_W'(order[i]);
      cfg.scramble.row_xor[i]  = 1'($urandom_range(0, 1));
    end
    foreach (order[i]) order[i] = i;
    for (int i = int'(cfg.col_bits) - 1; i > 0; i--) begin
      int j = $urandom_range(0, i);
      int unsigned tmp = order[i];
      order[i] = order[j];
      order[j] = tmp;
    end
    for (int i = 0; i < int'(cfg.col_bits); i++) begin
      cfg.scramble.col_perm[i] = COL_PERM_W'(order[i]);
      cfg.scramble.col_xor[i]  = 1'($urandom_range(0, 1));
    end
    build_maps();
  endfunction

  function automatic bit required_sel(input sel_e sel);
    return sel inside {SEL_ALL, SEL_CLASS, SEL_CLASS_CHANGED, SEL_GROUP, SEL_CHANGED_BASES};
  endfunction

  function automatic sweep_t random_sweep();
    sweep_t s;
    int unsigned a;
    int unsigned b;
    s = '0;
    s.order = order_e'($urandom_range(0, 2));
    s.down = 1'($urandom_range(0, 1));
    s.class_fn = class_fn_e'($urandom_range(0, 8));
    s.changed_class = CLASS_W'($urandom_range(0, 7));
    if ($urandom_range(0, 3) != 0) s.sel = sel_e'($urandom_range(0, 3));
    else s.sel = sel_e'($urandom_range(4, 11));
    if ($urandom_range(0, 9) == 0) s.sel = SEL_CHANGED_BASES;
    if (s.order == ORDER_COL && s.sel == SEL_ONE_PER_WL) s.sel = SEL_CLASS;
    if (s.order == ORDER_COL && s.class_fn == CFN_TILE5 && !required_sel(s.sel)) s.sel = SEL_ALL;
    s.sel_arg = 4'($urandom_range(0, 15));
    if (s.sel == SEL_CLASS || s.sel == SEL_GROUP) s.sel_arg = 4'($urandom_range(0, 7));
    a = $urandom_range(0, cfg.banks_m1);
    b = $urandom_range(0, cfg.banks_m1);
    s.bank_lo = BANK_W'(a < b ? a : b);
    s.bank_hi = BANK_W'(a < b ? b : a);
    a = $urandom_range(0, rows - 1);
    b = $urandom_range(0, rows - 1);
    if ($urandom_range(0, 2) == 0) begin
      a = 0;
      b = rows - 1;
    end
    // Keep large arrays to a window, often at one of the edges
    if (rows > 256) begin
      case ($urandom_range(
          0, 2
      ))
        0: a = 0;
        1: a = rows - 1 - $urandom_range(0, 40);
        default: a = $urandom_range(0, rows - 41);
      endcase
      b = a + $urandom_range(0, 40);
      if (b > rows - 1) b = rows - 1;
    end
    s.row_lo = ROW_W'(a < b ? a : b);
    s.row_hi = ROW_W'(a < b ? b : a);
    a = $urandom_range(0, cols - 1);
    b = $urandom_range(0, cols - 1);
    if ($urandom_range(0, 2) == 0) begin
      a = 0;
      b = cols - 1;
    end
    s.col_lo = COL_W'(a < b ? a : b);
    s.col_hi = COL_W'(a < b ? b : a);
    return s;
  endfunction

  function automatic string show(input addr_tok_t t);
    return $sformatf(
        "b%0d pr%0d pc%0d r%0d c%0d cls%0d dum%0d/%0d conj%0d/%0d adj%0d/%0d ev%05b",
        t.bank,
        t.prow,
        t.pcol,
        t.row,
        t.col,
        t.cell_class,
        t.dummy_prow,
        t.dummy_row,
        t.conj_prow,
        t.conj_row,
        t.adj_prow,
        t.adj_row,
        t.events
    );
  endfunction

  // Wait for the sweep port, bounded
  // A walk that never finishes keeps o_sweep_ready low, so the run ends here as a failure.
  task automatic wait_ready(input int index);
    int waited = 0;
    while (!sweep_ready && waited < READY_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    if (!sweep_ready) begin
      check(0, $sformatf("sweep %0d: o_sweep_ready low for %0d cycles", index, READY_LIMIT));
      $display("%0d passed, %0d failed", passed, failed);
      $fatal(1, "agen bench failed");
    end
  endtask

  // Run one sweep and compare every token
  task automatic run_sweep(input sweep_t s, input bit stall, input int index);
    addr_tok_t expected[$];
    int got = 0;
    int first_cycle = -1;
    int bubbles = 0;
    bit seen_last = 0;
    int timeout = 0;
    bit mismatch = 0;
    expect_tokens(s, expected);

    @(negedge clk);
    sweep_valid = 1;
    sweep = s;
    wait_ready(index);
    @(negedge clk);
    sweep_valid = 0;

    // Count edges from the handshake edge
    timeout = 1;
    while (!seen_last && timeout < 8 * expected.size() + 2000) begin
      tok_ready = stall ? 1'($urandom_range(0, 3) != 0) : 1'b1;
      @(posedge clk);
      if (tok_valid && tok_ready) begin
        if (first_cycle < 0) first_cycle = timeout;
        if (got < expected.size()) begin
          if (tok !== expected[got] && !mismatch) begin
            mismatch = 1;
            $display("  sweep %0d token %0d: expected %s", index, got, show(expected[got]));
            $display("  sweep %0d token %0d: seen     %s", index, got, show(tok));
          end
          check(tok === expected[got], $sformatf("sweep %0d token %0d fields", index, got));
        end
        got++;
        seen_last = tok.events.sweep_last;
      end else if (!tok_valid && first_cycle >= 0 && !stall) begin
        bubbles++;
      end
      @(negedge clk);
      timeout++;
    end
    tok_ready = 1;
    check(seen_last, $sformatf("sweep %0d ended with sweep_last", index));
    check(got == expected.size(), $sformatf(
          "sweep %0d token count %0d, expected %0d", index, got, expected.size()));
    if (!stall && required_sel(s.sel)) begin
      check(bubbles == 0, $sformatf("sweep %0d has %0d bubbles", index, bubbles));
      if (!expect_empty(s))
        check(first_cycle == FIRST_LATENCY, $sformatf(
              "sweep %0d first token taken %0d edges after the handshake", index, first_cycle));
    end
    if (mismatch || (got != expected.size())) begin
      $display(
          "  sweep %0d: order %s down %0d fn %s sel %s arg %0d chg %0d banks %0d-%0d rows %0d-%0d cols %0d-%0d geom %0dx%0d",
          index, s.order.name(), s.down, s.class_fn.name(), s.sel.name(), s.sel_arg,
          s.changed_class, s.bank_lo, s.bank_hi, s.row_lo, s.row_hi, s.col_lo, s.col_hi, rows,
          cols);
    end
  endtask

  // Flush in mid-sweep, then check the next sweep is clean
  task automatic run_flush(input int index);
    sweep_t s;
    s = '0;
    s.order = ORDER_ROW;
    s.row_hi = ROW_W'(rows - 1);
    s.col_hi = COL_W'(cols - 1);
    @(negedge clk);
    sweep_valid = 1;
    sweep = s;
    wait_ready(index);
    @(negedge clk);
    sweep_valid = 0;
    repeat ($urandom_range(1, 12)) @(negedge clk);
    flush = 1;
    @(negedge clk);
    flush = 0;
    check(!tok_valid, $sformatf("flush %0d: no token after flush", index));
    repeat (3) begin
      @(negedge clk);
      check(!tok_valid, $sformatf("flush %0d: still no token", index));
    end
  endtask

  // Reset in mid-sweep, then check the ports stay closed until it ends
  task automatic run_reset(input int index);
    sweep_t s;
    s = '0;
    s.order = ORDER_COL;
    s.row_hi = ROW_W'(rows - 1);
    s.col_hi = COL_W'(cols - 1);
    @(negedge clk);
    sweep_valid = 1;
    sweep = s;
    wait_ready(index);
    @(negedge clk);
    sweep_valid = 0;
    repeat ($urandom_range(1, 12)) @(negedge clk);
    rst_n = 0;
    repeat (3) begin
      @(negedge clk);
      check(!tok_valid && !sweep_ready, $sformatf("reset %0d: ports closed in reset", index));
    end
    rst_n = 1;
    check(!tok_valid && !sweep_ready, $sformatf("reset %0d: closed in the first cycle", index));
    @(negedge clk);
    check(!tok_valid && sweep_ready, $sformatf("reset %0d: ready after reset", index));
  endtask

  // Sparse tiled rows, where the walker holds a word while it skips runs of empty lines
  task automatic run_sparse(input int first_index);
    sweep_t s;
    int index = first_index;
    do random_cfg(); while (cfg.row_bits < 6);
    repeat (2) @(negedge clk);
    foreach (SPARSE_SEL[k]) begin
      for (int variant = 0; variant < 4; variant++) begin
        s = '0;
        s.order = (variant < 2) ? ORDER_ROW : ORDER_ZIGZAG;
        s.down = variant[0];
        s.class_fn = CFN_TILE5;
        s.sel = SPARSE_SEL[k];
        s.sel_arg = 4'd14;
        s.changed_class = 4'd3;
        s.row_hi = ROW_W'((rows > 64) ? 63 : rows - 1);
        s.col_lo = COL_W'(cols - 1);
        s.col_hi = COL_W'(cols - 1);
        s.bank_hi = BANK_W'(cfg.banks_m1);
        run_sweep(s, variant[1], index);
        index++;
      end
    end
  endtask

  // Resistive-open classes of rows 0 to 7 in both layouts, and the state rule of the zigzag.
  // With Cp (classes 0 and 2 at 1), rows 2k - 1 and 2k must hold equal states in every column
  // of a folded array and opposite states in an open one, and the rows of a pair always differ.
  task automatic run_res_open(input int first_index);
    localparam logic [3:0] CP = 4'b0101;
    localparam int unsigned ROW2_FOLDED[4] = '{1, 0, 1, 0};
    localparam int unsigned ROW3_FOLDED[4] = '{2, 3, 2, 3};
    localparam int unsigned ROW2_OPEN[4] = '{0, 1, 0, 1};
    localparam int unsigned ROW3_OPEN[4] = '{3, 2, 3, 2};
    sweep_t s;
    int unsigned cls[8][4];
    bit state[8][4];
    int got;
    for (int layout = 0; layout < 2; layout++) begin
      random_cfg();
      cfg.row_bits = ROW_BITS_W'(3);
      cfg.col_bits = COL_BITS_W'(2);
      cfg.folded   = layout[0];
      for (int i = 0; i < ROW_W; i++) cfg.scramble.row_perm[i] = ROW_PERM_W'(i);
      for (int i = 0; i < COL_W; i++) cfg.scramble.col_perm[i] = COL_PERM_W'(i);
      cfg.scramble.row_xor = '0;
      cfg.scramble.col_xor = '0;
      build_maps();
      repeat (2) @(negedge clk);
      s = '0;
      s.order = ORDER_ZIGZAG;
      s.class_fn = CFN_RES_OPEN;
      s.row_hi = ROW_W'(7);
      s.col_hi = COL_W'(3);
      run_sweep(s, 1'b0, first_index + layout);

      // Collect the classes the generator gives in a second pass
      @(negedge clk);
      sweep_valid = 1;
      sweep = s;
      wait_ready(first_index + layout);
      @(negedge clk);
      sweep_valid = 0;
      got = 0;
      while (got < 32) begin
        @(posedge clk);
        if (tok_valid) begin
          cls[tok.prow][tok.pcol]   = tok.cell_class;
          state[tok.prow][tok.pcol] = CP[tok.cell_class[1:0]];
          got++;
        end
        @(negedge clk);
      end
      for (int c = 0; c < 4; c++) begin
        check(cls[2][c] == (layout ? ROW2_FOLDED[c] : ROW2_OPEN[c]), $sformatf(
              "res-open folded %0d row 2 col %0d class %0d", layout, c, cls[2][c]));
        check(cls[3][c] == (layout ? ROW3_FOLDED[c] : ROW3_OPEN[c]), $sformatf(
              "res-open folded %0d row 3 col %0d class %0d", layout, c, cls[3][c]));
        for (int r = 0; r < 8; r += 2) begin
          check(state[r][c] != state[r+1][c], $sformatf(
                "res-open folded %0d rows %0d and %0d col %0d hold one state", layout, r, r + 1, c
                ));
          check(state[r][c] == (layout ? state[(r+7)%8][c] : !state[(r+7)%8][c]), $sformatf(
                "res-open folded %0d rows %0d and %0d col %0d", layout, (r + 7) % 8, r, c));
        end
      end
    end
  endtask

  // Hand over a second sweep while the first one's tokens wait at a stalled output
  task automatic run_overlap(input int first_index);
    sweep_t first;
    sweep_t second;
    addr_tok_t expected[$];
    addr_tok_t more[$];
    int got;
    int timeout;
    bit mismatch;
    int overlaps = 0;
    for (int pair = 0; pair < 40; pair++) begin
      if (pair % 10 == 0) begin
        random_cfg();
        repeat (2) @(negedge clk);
      end
      first  = random_sweep();
      second = random_sweep();
      expect_tokens(first, expected);
      expect_tokens(second, more);
      expected = {expected, more};
      got = 0;
      timeout = 0;
      mismatch = 0;
      fork
        begin
          @(negedge clk);
          sweep_valid = 1;
          sweep = first;
          wait_ready(first_index + pair);
          @(negedge clk);
          sweep = second;
          wait_ready(first_index + pair);
          if (tok_valid) overlaps++;
          @(negedge clk);
          sweep_valid = 0;
        end
        begin
          while (got < expected.size() && timeout < 16 * expected.size() + 2000) begin
            tok_ready = 1'($urandom_range(0, 3) == 0);
            @(posedge clk);
            if (tok_valid && tok_ready) begin
              if (tok !== expected[got] && !mismatch) begin
                mismatch = 1;
                $display("  overlap %0d token %0d: expected %s", pair, got, show(expected[got]));
                $display("  overlap %0d token %0d: seen     %s", pair, got, show(tok));
              end
              check(tok === expected[got], $sformatf("overlap %0d token %0d fields", pair, got));
              got++;
            end
            @(negedge clk);
            timeout++;
          end
        end
      join
      tok_ready = 1;
      check(got == expected.size(), $sformatf(
            "overlap %0d token count %0d, expected %0d", pair, got, expected.size()));
      repeat (3) @(negedge clk);
      check(!tok_valid, $sformatf("overlap %0d: no token after the second sweep", pair));
    end
    $display("overlapped sweeps: %0d of 40 second sweeps taken with a token waiting", overlaps);
    check(overlaps >= 10, "overlapped sweeps: too few second sweeps taken with a token waiting");
  endtask

  initial begin
    sweep_t s;
    void'($urandom(SEED));
    rst_n = 0;
    flush = 0;
    sweep_valid = 0;
    sweep = '0;
    tok_ready = 1;
    random_cfg();
    repeat (4) @(negedge clk);
    rst_n = 1;
    @(negedge clk);

    for (int i = 0; i < SWEEPS; i++) begin
      if (i % 50 == 0) begin
        random_cfg();
        repeat (2) @(negedge clk);
        $display("sweep %0d: geometry %0d rows x %0d columns, %0d banks, %0d passed, %0d failed",
                 i, rows, cols, cfg.banks_m1 + 1, passed, failed);
      end
      s = random_sweep();
      run_sweep(s, (i % 4 == 3), i);
      if (i % 97 == 5) run_flush(i);
      if (i % 131 == 7) run_reset(i);
    end

    $display("sparse tiled rows, %0d passed, %0d failed", passed, failed);
    run_sparse(SWEEPS);

    $display("resistive-open classes, %0d passed, %0d failed", passed, failed);
    run_res_open(SWEEPS + 12);

    $display("overlapped sweeps, %0d passed, %0d failed", passed, failed);
    run_overlap(SWEEPS + 14);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "agen bench failed");
    $finish;
  end

endmodule
