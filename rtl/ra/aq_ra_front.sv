// Analyzer must-repair front end

module aq_ra_front
  import aq_pkg::*;
#(
    parameter string MACRO = "fakeram_256x128",
    parameter int unsigned ENTRIES = SPARSE_ENTRIES,
    parameter int unsigned SLOT_W = $clog2(ENTRIES),
    parameter int unsigned COUNT_W = $clog2(ENTRIES + 1)
) (
    input  logic                                                             clk,
    input  logic                                                             rst_n,
    input  logic                                                             i_start,
    input  bank_used_t [          BANKS-1:0]                                 i_seed,
    input  logic                                                             i_fail_valid,
    output logic                                                             o_fail_ready,
    input  word_addr_t                                                       i_fail,
    output logic                                                             o_analyzed,
    output logic                                                             o_dropped,
    output logic                                                             o_idle,
    output logic       [          BANKS-1:0]                                 o_unrepairable,
    output logic       [          BANKS-1:0][        COUNT_W-1:0]            o_sparse,
    output logic       [          BANKS-1:0][SPARE_ROW_CNT_W-1:0]            o_must_rows,
    output logic       [          BANKS-1:0][SPARE_COL_CNT_W-1:0]            o_must_cols,
    output logic       [          BANKS-1:0][     SPARE_ROWS-1:0][ROW_W-1:0] o_must_row,
    output logic       [          BANKS-1:0][     SPARE_COLS-1:0][COL_W-1:0] o_must_col,
    input  logic                                                             i_final,
    input  logic                                                             i_load_valid,
    input  logic       [         BANK_W-1:0]                                 i_load_bank,
    output logic                                                             o_load_done,
    output logic       [        ENTRIES-1:0]                                 o_entry_valid,
    output logic       [SPARE_ROW_CNT_W-1:0]                                 o_free_rows,
    output logic       [SPARE_COL_CNT_W-1:0]                                 o_free_cols,
    input  logic                                                             i_probe_valid,
    input  logic       [         SLOT_W-1:0]                                 i_probe_slot,
    output logic                                                             o_probe_valid,
    output logic       [        ENTRIES-1:0]                                 o_probe_row_eq,
    output logic       [        ENTRIES-1:0]                                 o_probe_col_eq,
    input  logic                                                             i_append_valid,
    input  logic                                                             i_append_col,
    input  logic       [         SLOT_W-1:0]                                 i_append_slot
);

  localparam int unsigned ROW_SEL_W = $clog2(SPARE_ROWS);
  localparam int unsigned COL_SEL_W = $clog2(SPARE_COLS);

  function automatic logic [COUNT_W-1:0] count_ones(input logic [ENTRIES-1:0] bits);
    logic [COUNT_W-1:0] total;
    total = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      total = total + COUNT_W'(bits[i]);
    end
    return total;
  endfunction

  function automatic logic [SLOT_W-1:0] first_one(input logic [ENTRIES-1:0] bits);
    logic [SLOT_W-1:0] index;
    index = '0;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (bits[i]) begin
        index = SLOT_W'(i);
      end
    end
    return index;
  endfunction

  function automatic logic on_must_line(
      input logic [ROW_W-1:0] row, input logic [COL_W-1:0] col,
      input logic [SPARE_ROW_CNT_W-1:0] rows, input logic [SPARE_ROWS-1:0][ROW_W-1:0] row_addr,
      input logic [SPARE_COL_CNT_W-1:0] cols, input logic [SPARE_COLS-1:0][COL_W-1:0] col_addr);
    logic hit;
    hit = 1'b0;
    for (int k = 0; k < SPARE_ROWS; k++) begin
      if ((SPARE_ROW_CNT_W'(k) < rows) && (row_addr[k] == row)) begin
        hit = 1'b1;
      end
    end
    for (int k = 0; k < SPARE_COLS; k++) begin
      if ((SPARE_COL_CNT_W'(k) < cols) && (col_addr[k] == col)) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  function automatic logic [COUNT_W-1:0] sparse_bound(input logic [SPARE_ROW_CNT_W-1:0] rows,
                                                      input logic [SPARE_COL_CNT_W-1:0] cols);
    return (COUNT_W'(rows) * COUNT_W'(cols)) << 1;
  endfunction

  // Per-bank state
  logic [BANKS-1:0][SPARE_ROWS-1:0][ROW_W-1:0] must_row_r;
  logic [BANKS-1:0][SPARE_ROW_CNT_W-1:0] must_rows_r;
  logic [BANKS-1:0][SPARE_COLS-1:0][COL_W-1:0] must_col_r;
  logic [BANKS-1:0][SPARE_COL_CNT_W-1:0] must_cols_r;
  logic [BANKS-1:0][SPARE_ROW_CNT_W-1:0] seed_rows_r;
  logic [BANKS-1:0][SPARE_COL_CNT_W-1:0] seed_cols_r;
  logic [BANKS-1:0] unrepairable_r;
  logic [BANKS-1:0][COUNT_W-1:0] sparse_r;

  // Match stage view
  logic [ENTRIES-1:0] entry_valid;
  logic [BANK_W-1:0] current_bank;
  logic loaded;
  logic store_full;
  logic [SPARE_ROW_CNT_W-1:0] free_rows_r;
  logic [SPARE_COL_CNT_W-1:0] free_cols_r;
  logic [SPARE_ROW_CNT_W-1:0] free_rows_nxt;
  logic [SPARE_COL_CNT_W-1:0] free_cols_nxt;
  logic current_dead;
  logic [COUNT_W-1:0] current_sparse;
  logic [COUNT_W-1:0] bound;
  logic [COUNT_W-1:0] current_sparse_nxt;
  logic over_bound_r;
  logic over_bound_nxt;

  // Stage A and its match against the must-repair lists
  logic a_valid_r;
  word_addr_t a_addr_r;
  word_addr_t ahead_addr;
  logic a_must_r;
  logic lists_changed_r;
  logic a_dead;
  logic a_bank_match;
  logic a_hit;
  logic a_stall;
  logic a_resolved;
  logic a_advance;
  logic a_swap;

  // Shared compare
  logic [ROW_W-1:0] key_row;
  logic [COL_W-1:0] key_col;
  logic [ENTRIES-1:0] row_eq;
  logic [ENTRIES-1:0] col_eq;
  logic [SLOT_W-1:0] pick_slot;
  logic [ROW_W-1:0] pick_row;
  logic [COL_W-1:0] pick_col;

  // Check stage, for a new fail (B) or a cascade or allocator probe
  logic b_valid_r;
  logic [ROW_W-1:0] check_row_r;
  logic [COL_W-1:0] check_col_r;
  logic [ENTRIES-1:0] row_eq_r;
  logic [ENTRIES-1:0] col_eq_r;
  logic [COUNT_W-1:0] row_count;
  logic [COUNT_W-1:0] col_count;

  // Cascade and probe
  logic [ENTRIES-1:0] pending_r;
  logic [SLOT_W-1:0] pending_slot;
  logic p1_valid_r;
  logic p1_alloc_r;
  logic [ROW_W-1:0] p1_row_r;
  logic [COL_W-1:0] p1_col_r;
  logic p2_valid_r;
  logic p2_alloc_r;
  logic cascade_check;
  logic cascade_busy;

  // Commit requests
  logic promote;
  logic promote_col;
  logic [ENTRIES-1:0] promote_mask;
  logic [COUNT_W-1:0] promote_freed;
  logic promote_fail;
  logic insert;
  logic make_dead;
  logic add_line;
  logic add_col;
  logic [ROW_W-1:0] add_row_addr;
  logic [COL_W-1:0] add_col_addr;
  logic bound_fail;

  // Swap
  logic swap_busy;
  logic swap_done;
  logic [BANK_W-1:0] swap_bank;

  // Loaded bank view
  assign current_dead = unrepairable_r[current_bank];
  assign current_sparse = sparse_r[current_bank];
  assign bound = sparse_bound(free_rows_r, free_cols_r);

  // Match the next fail of stage A against its bank's must-repair lists a cycle ahead
  assign ahead_addr = (o_fail_ready && i_fail_valid) ? i_fail : a_addr_r;

  always_ff @(posedge clk) begin
    a_must_r <= on_must_line(
        ahead_addr.row,
        ahead_addr.col,
        must_rows_r[ahead_addr.bank],
        must_row_r[ahead_addr.bank],
        must_cols_r[ahead_addr.bank],
        must_col_r[ahead_addr.bank]
    );
  end

  // Compare one key with every entry, for stage A or for a probe
  // A probe in flight always stalls stage A, so the two never share a cycle.
  assign key_row = p1_valid_r ? p1_row_r : a_addr_r.row;
  assign key_col = p1_valid_r ? p1_col_r : a_addr_r.col;

  assign a_hit = |(row_eq & col_eq);
  // Take a bank that the bound condemns in this cycle as dead already. Its flag is
  // set at the next edge, too late for a fail that leaves A in this cycle.
  assign a_dead = unrepairable_r[a_addr_r.bank] || (a_bank_match && bound_fail);
  assign a_bank_match = loaded && (current_bank == a_addr_r.bank);

  // A state-changing fail in B, a cascade, a list write or a swap makes the
  // compare at A stale, so A holds and compares again once the state has settled.
  assign a_stall = b_valid_r || cascade_busy || lists_changed_r || swap_busy || i_final;
  assign a_resolved = a_dead || a_must_r || a_bank_match;
  assign a_advance = a_valid_r && !a_stall && a_resolved;
  assign a_swap = a_valid_r && !a_stall && !a_resolved;
  assign o_fail_ready = !a_valid_r || a_advance;
  assign o_analyzed = a_advance && !a_dead;
  assign o_dropped = a_advance && a_dead;

  // Count at the check stage
  // A new fail is not in the store yet, so it counts itself.
  assign row_count = count_ones(row_eq_r) + COUNT_W'(b_valid_r);
  assign col_count = count_ones(col_eq_r) + COUNT_W'(b_valid_r);

  // Pick the next cascade check
  assign pending_slot = first_one(pending_r);
  assign cascade_check = p2_valid_r && !p2_alloc_r;
  assign cascade_busy = (|pending_r) || (p1_valid_r && !p1_alloc_r) || cascade_check;

  // Read one entry for the cascade, a probe or an appended cover line
  always_comb begin
    pick_slot = pending_slot;
    if (i_final) begin
      pick_slot = i_append_valid ? i_append_slot : i_probe_slot;
    end
  end


  // Decide the commit of B or the cascade
  always_comb begin
    promote = 1'b0;
    promote_col = 1'b0;
    promote_fail = 1'b0;
    promote_mask = row_eq_r;
    promote_freed = row_count - COUNT_W'(b_valid_r);
    insert = 1'b0;
    make_dead = 1'b0;
    if ((b_valid_r || cascade_check) && !current_dead) begin
      if (row_count > COUNT_W'(free_cols_r)) begin
        promote = 1'b1;
      end else if (col_count > COUNT_W'(free_rows_r)) begin
        promote = 1'b1;
        promote_col = 1'b1;
        promote_mask = col_eq_r;
        promote_freed = col_count - COUNT_W'(b_valid_r);
      end else if (b_valid_r && store_full) begin
        make_dead = 1'b1;
      end else if (b_valid_r) begin
        insert = 1'b1;
      end
    end

    // A promotion past the free spares of its kind condemns the bank
    if (promote && !promote_col && (free_rows_r == '0)) begin
      promote_fail = 1'b1;
    end
    if (promote && promote_col && (free_cols_r == '0)) begin
      promote_fail = 1'b1;
    end
  end

  // Check the sparse bound once the bank has settled
  assign bound_fail = loaded && over_bound_r && !b_valid_r && !cascade_busy && !i_final &&
      !swap_busy;

  // Lines written into the must-repair lists
  always_comb begin
    add_line = 1'b0;
    add_col = 1'b0;
    add_row_addr = check_row_r;
    add_col_addr = check_col_r;
    if (promote && !promote_fail) begin
      add_line = 1'b1;
      add_col  = promote_col;
    end else if (i_append_valid) begin
      add_line = 1'b1;
      add_col = i_append_col;
      add_row_addr = pick_row;
      add_col_addr = pick_col;
    end
  end

  // Advance the fail pipeline
  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      a_valid_r <= 1'b0;
      b_valid_r <= 1'b0;
      lists_changed_r <= 1'b0;
    end else begin
      if (o_fail_ready) begin
        a_valid_r <= i_fail_valid;
      end
      b_valid_r <= a_advance && !a_dead && !a_must_r && !a_hit;
      lists_changed_r <= add_line;
    end
  end

  always_ff @(posedge clk) begin
    if (o_fail_ready && i_fail_valid) begin
      a_addr_r <= i_fail;
    end
    check_row_r <= key_row;
    check_col_r <= key_col;
    row_eq_r <= row_eq;
    col_eq_r <= col_eq;
  end

  // Run the probe pipeline for the cascade and the allocator
  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      pending_r  <= '0;
      p1_valid_r <= 1'b0;
      p1_alloc_r <= 1'b0;
      p2_valid_r <= 1'b0;
      p2_alloc_r <= 1'b0;
    end else if ((promote || make_dead || bound_fail) && !i_final) begin
      pending_r  <= (promote && !promote_fail) ? (entry_valid & ~promote_mask) : '0;
      p1_valid_r <= 1'b0;
      p2_valid_r <= 1'b0;
    end else begin
      p2_valid_r <= p1_valid_r;
      p2_alloc_r <= p1_alloc_r;
      if (i_final) begin
        p1_valid_r <= i_probe_valid;
        p1_alloc_r <= 1'b1;
      end else begin
        p1_valid_r <= |pending_r;
        p1_alloc_r <= 1'b0;
        pending_r[pending_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    p1_row_r <= pick_row;
    p1_col_r <= pick_col;
  end

  assign o_probe_valid  = p2_valid_r && p2_alloc_r;
  assign o_probe_row_eq = row_eq_r;
  assign o_probe_col_eq = col_eq_r;

  // Keep the sparse faults of the loaded bank and swap bank lines
  aq_ra_store #(
      .MACRO  (MACRO),
      .ENTRIES(ENTRIES),
      .SLOT_W (SLOT_W)
  ) u_store (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_start     (i_start),
      .i_key_row   (key_row),
      .i_key_col   (key_col),
      .o_row_eq    (row_eq),
      .o_col_eq    (col_eq),
      .i_pick_slot (pick_slot),
      .o_pick_row  (pick_row),
      .o_pick_col  (pick_col),
      .i_free      (promote && !promote_fail),
      .i_free_mask (promote_mask),
      .i_insert    (insert),
      .i_insert_row(check_row_r),
      .i_insert_col(check_col_r),
      .i_swap      (a_swap),
      .i_swap_bank (a_addr_r.bank),
      .i_final     (i_final),
      .i_load_valid(i_load_valid),
      .i_load_bank (i_load_bank),
      .o_load_done (o_load_done),
      .o_busy      (swap_busy),
      .o_swap_done (swap_done),
      .o_swap_bank (swap_bank),
      .o_loaded    (loaded),
      .o_bank      (current_bank),
      .o_valid     (entry_valid),
      .o_full      (store_full)
  );

  // Track the free spares of the loaded bank
  always_comb begin
    free_rows_nxt = free_rows_r;
    free_cols_nxt = free_cols_r;
    if (swap_done) begin
      free_rows_nxt = seed_rows_r[swap_bank] - must_rows_r[swap_bank];
      free_cols_nxt = seed_cols_r[swap_bank] - must_cols_r[swap_bank];
    end else if (add_line && !add_col) begin
      free_rows_nxt = free_rows_r - 1'b1;
    end else if (add_line && add_col) begin
      free_cols_nxt = free_cols_r - 1'b1;
    end
  end

  // Count the sparse faults of the loaded bank after this cycle's commit
  always_comb begin
    current_sparse_nxt = current_sparse;
    if (promote && !promote_fail) begin
      current_sparse_nxt = current_sparse - promote_freed;
    end else if (insert) begin
      current_sparse_nxt = current_sparse + 1'b1;
    end
  end

  // Compare the next cycle's bank with its bound a cycle ahead
  // The bank select and the compare would otherwise lie on the path to
  // o_idle. Nothing commits during a swap, so the arriving bank is taken as stored.
  always_comb begin
    if (swap_done) begin
      over_bound_nxt = !unrepairable_r[swap_bank] &&
          (sparse_r[swap_bank] > sparse_bound(free_rows_nxt, free_cols_nxt));
    end else begin
      over_bound_nxt = !(current_dead || promote_fail || make_dead || bound_fail) &&
          (current_sparse_nxt > sparse_bound(free_rows_nxt, free_cols_nxt));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      free_rows_r  <= '0;
      free_cols_r  <= '0;
      over_bound_r <= 1'b0;
    end else begin
      free_rows_r  <= free_rows_nxt;
      free_cols_r  <= free_cols_nxt;
      over_bound_r <= over_bound_nxt;
    end
  end

  // Update the per-bank state
  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      must_rows_r <= '0;
      must_cols_r <= '0;
      unrepairable_r <= '0;
      sparse_r <= '0;
      for (int b = 0; b < BANKS; b++) begin
        seed_rows_r[b] <= (i_seed[b].rows >= SPARE_ROW_CNT_W'(SPARE_ROWS)) ? '0 :
            SPARE_ROW_CNT_W'(SPARE_ROWS) - i_seed[b].rows;
        seed_cols_r[b] <= (i_seed[b].cols >= SPARE_COL_CNT_W'(SPARE_COLS)) ? '0 :
            SPARE_COL_CNT_W'(SPARE_COLS) - i_seed[b].cols;
      end
    end else begin
      if (promote_fail || make_dead || bound_fail) begin
        unrepairable_r[current_bank] <= 1'b1;
      end
      if ((promote && !promote_fail) || insert) begin
        sparse_r[current_bank] <= current_sparse_nxt;
      end
      if (add_line && !add_col) begin
        must_rows_r[current_bank] <= must_rows_r[current_bank] + 1'b1;
      end
      if (add_line && add_col) begin
        must_cols_r[current_bank] <= must_cols_r[current_bank] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (add_line && !add_col) begin
      must_row_r[current_bank][must_rows_r[current_bank][ROW_SEL_W-1:0]] <= add_row_addr;
    end
    if (add_line && add_col) begin
      must_col_r[current_bank][must_cols_r[current_bank][COL_SEL_W-1:0]] <= add_col_addr;
    end
  end

  // Publish the lists and status
  assign o_must_rows = must_rows_r;
  assign o_must_cols = must_cols_r;
  assign o_must_row = must_row_r;
  assign o_must_col = must_col_r;
  assign o_unrepairable = unrepairable_r;
  assign o_sparse = sparse_r;
  assign o_entry_valid = entry_valid;
  assign o_free_rows = free_rows_r;
  assign o_free_cols = free_cols_r;
  assign o_idle = !a_valid_r && !b_valid_r && !cascade_busy && !swap_busy && !bound_fail;

`ifndef SYNTHESIS
  a_single_commit :
  assert property (@(posedge clk) disable iff (!rst_n) !(b_valid_r && cascade_check));
  a_no_append_in_test :
  assert property (@(posedge clk) disable iff (!rst_n) i_append_valid |-> (i_final && !promote));
  a_b_on_loaded_bank :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid_r |-> loaded);
  a_pending_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (pending_r & ~entry_valid) == '0);
  a_probe_stalls_a :
  assert property (@(posedge clk) disable iff (!rst_n) p1_valid_r |-> !a_advance);
  a_room_for_line :
  assert property (@(posedge clk) disable iff (!rst_n)
                   add_line |-> (add_col ? (free_cols_r != '0) : (free_rows_r != '0)));
  a_free_rows_match :
  assert property (@(posedge clk) disable iff (!rst_n || i_start)
                   (loaded && !swap_busy) |->
                   free_rows_r == seed_rows_r[current_bank] - must_rows_r[current_bank]);
  a_free_cols_match :
  assert property (@(posedge clk) disable iff (!rst_n || i_start)
                   (loaded && !swap_busy) |->
                   free_cols_r == seed_cols_r[current_bank] - must_cols_r[current_bank]);
  a_must_match_current :
  assert property (@(posedge clk) disable iff (!rst_n || i_start) (a_valid_r && !a_stall) |->
                   a_must_r == on_must_line(
      a_addr_r.row,
      a_addr_r.col,
      must_rows_r[a_addr_r.bank],
      must_row_r[a_addr_r.bank],
      must_cols_r[a_addr_r.bank],
      must_col_r[a_addr_r.bank]
  ));
  a_over_bound_current :
  assert property (@(posedge clk) disable iff (!rst_n)
                   over_bound_r == (!current_dead && (current_sparse > bound)));
  a_drop_past_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (a_advance && a_bank_match && over_bound_r) |-> o_dropped);
  a_swap_without_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   swap_done |-> !(promote || insert || make_dead || add_line));
  a_idle_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_idle |-> (!a_valid_r && !b_valid_r && (pending_r == '0) && !swap_busy &&
                               !(p1_valid_r && !p1_alloc_r) && !(p2_valid_r && !p2_alloc_r)));
  a_idle_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (o_idle && loaded && !i_final) |->
                   (current_dead || (current_sparse <= bound)));
  a_sparse_matches :
  assert property (@(posedge clk) disable iff (!rst_n || i_start)
                   (loaded && !swap_busy) |-> sparse_r[current_bank] == $countones(
      entry_valid
  ));
`endif

endmodule
