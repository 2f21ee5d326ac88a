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

  localparam int unsigned LINE_WORDS = 4;
  localparam int unsigned WORD_ENTRIES = ENTRIES / LINE_WORDS;
  localparam int unsigned ENTRY_W = 1 + ROW_W + COL_W;
  localparam int unsigned WORD_W = WORD_ENTRIES * ENTRY_W;
  localparam int unsigned WORD_SEL_W = $clog2(LINE_WORDS);
  localparam int unsigned TOP_SLOT = ENTRIES - WORD_ENTRIES;
  localparam int unsigned ROW_SEL_W = $clog2(SPARE_ROWS);
  localparam int unsigned COL_SEL_W = $clog2(SPARE_COLS);

  typedef enum logic [1:0] {
    SW_IDLE  = 2'd0,
    SW_WRITE = 2'd1,
    SW_READ  = 2'd2,
    SW_LOAD  = 2'd3
  } swap_e;

  typedef struct packed {
    logic             valid;
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] col;
  } entry_t;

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

  // Per-bank state
  logic [BANKS-1:0][SPARE_ROWS-1:0][ROW_W-1:0] must_row_r;
  logic [BANKS-1:0][SPARE_ROW_CNT_W-1:0] must_rows_r;
  logic [BANKS-1:0][SPARE_COLS-1:0][COL_W-1:0] must_col_r;
  logic [BANKS-1:0][SPARE_COL_CNT_W-1:0] must_cols_r;
  logic [BANKS-1:0][SPARE_ROW_CNT_W-1:0] seed_rows_r;
  logic [BANKS-1:0][SPARE_COL_CNT_W-1:0] seed_cols_r;
  logic [BANKS-1:0] unrepairable_r;
  logic [BANKS-1:0] line_ok_r;
  logic [BANKS-1:0][COUNT_W-1:0] sparse_r;

  // Match stage, holding the loaded bank
  logic [ENTRIES-1:0] valid_r;
  logic [ENTRIES-1:0][ROW_W-1:0] row_r;
  logic [ENTRIES-1:0][COL_W-1:0] col_r;
  logic [BANK_W-1:0] current_bank_r;
  logic loaded_r;
  logic dirty_r;
  logic [SPARE_ROW_CNT_W-1:0] free_rows_r;
  logic [SPARE_COL_CNT_W-1:0] free_cols_r;
  logic [ENTRIES-1:0] free_slot;
  logic [ENTRIES-1:0] free_slot_r;
  logic full_r;
  logic current_dead;
  logic [COUNT_W-1:0] bound;

  // Stage A and its copy of the fail's must-repair lists
  logic a_valid_r;
  word_addr_t a_addr_r;
  logic [SPARE_ROWS-1:0][ROW_W-1:0] a_must_row_r;
  logic [SPARE_ROW_CNT_W-1:0] a_must_rows_r;
  logic [SPARE_COLS-1:0][COL_W-1:0] a_must_col_r;
  logic [SPARE_COL_CNT_W-1:0] a_must_cols_r;
  logic [BANK_W-1:0] ahead_bank;
  logic lists_changed_r;
  logic a_dead;
  logic a_must;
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

  // Swap and RAM
  swap_e swap_r;
  logic [BANK_W-1:0] swap_bank_r;
  logic swap_final_r;
  logic swap_start;
  logic swap_done;
  logic [BANK_W-1:0] swap_bank;
  logic load_hit;
  logic ram_en;
  logic ram_we;
  logic [BANK_W+WORD_SEL_W-1:0] ram_addr;
  logic [WORD_W-1:0] ram_wdata;
  logic [WORD_W-1:0] ram_rdata;
  entry_t [WORD_ENTRIES-1:0] word_in;
  logic [WORD_SEL_W-1:0] word_r;
  logic swap_last;
  logic shift;
  logic load_done_r;

  // Loaded bank view
  assign current_dead = unrepairable_r[current_bank_r];
  assign bound = (COUNT_W'(free_rows_r) * COUNT_W'(free_cols_r)) << 1;

  // Copy the must-repair lists of the next fail's bank a cycle ahead
  assign ahead_bank = (o_fail_ready && i_fail_valid) ? i_fail.bank : a_addr_r.bank;

  always_ff @(posedge clk) begin
    a_must_row_r  <= must_row_r[ahead_bank];
    a_must_rows_r <= must_rows_r[ahead_bank];
    a_must_col_r  <= must_col_r[ahead_bank];
    a_must_cols_r <= must_cols_r[ahead_bank];
  end

  // Match the fail at stage A
  always_comb begin
    a_must = 1'b0;
    for (int k = 0; k < SPARE_ROWS; k++) begin
      if ((SPARE_ROW_CNT_W'(k) < a_must_rows_r) && (a_must_row_r[k] == a_addr_r.row)) begin
        a_must = 1'b1;
      end
    end
    for (int k = 0; k < SPARE_COLS; k++) begin
      if ((SPARE_COL_CNT_W'(k) < a_must_cols_r) && (a_must_col_r[k] == a_addr_r.col)) begin
        a_must = 1'b1;
      end
    end
  end

  // Compare one key with every entry, for stage A or for a probe
  // A probe in flight always stalls stage A, so the two never share a cycle.
  assign key_row = p1_valid_r ? p1_row_r : a_addr_r.row;
  assign key_col = p1_valid_r ? p1_col_r : a_addr_r.col;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      row_eq[i] = valid_r[i] && (row_r[i] == key_row);
      col_eq[i] = valid_r[i] && (col_r[i] == key_col);
    end
  end

  assign a_hit = |(row_eq & col_eq);
  assign a_dead = unrepairable_r[a_addr_r.bank];
  assign a_bank_match = loaded_r && (current_bank_r == a_addr_r.bank);

  // A state-changing fail in B, a cascade, a list write or a swap makes the
  // compare at A stale, so A holds and compares again once the state has settled.
  assign a_stall = b_valid_r || cascade_busy || lists_changed_r || (swap_r != SW_IDLE) || i_final;
  assign a_resolved = a_dead || a_must || a_bank_match;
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

  assign pick_row = row_r[pick_slot];
  assign pick_col = col_r[pick_slot];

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
      end else if (b_valid_r && full_r) begin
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
  assign bound_fail = loaded_r && !current_dead && !b_valid_r && !cascade_busy && !i_final &&
      (swap_r == SW_IDLE) && (sparse_r[current_bank_r] > bound);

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
      b_valid_r <= a_advance && !a_dead && !a_must && !a_hit;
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
      pending_r  <= (promote && !promote_fail) ? (valid_r & ~promote_mask) : '0;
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

  assign o_probe_valid = p2_valid_r && p2_alloc_r;
  assign o_probe_row_eq = row_eq_r;
  assign o_probe_col_eq = col_eq_r;

  // Start a bank swap for a fail or for the allocator
  assign load_hit = loaded_r && (current_bank_r == i_load_bank);
  assign swap_start = (swap_r == SW_IDLE) && (a_swap || (i_load_valid && !load_hit));
  assign swap_bank = i_final ? i_load_bank : a_addr_r.bank;
  assign swap_last = (word_r == WORD_SEL_W'(LINE_WORDS - 1));
  assign swap_done = ((swap_r == SW_READ) && !line_ok_r[swap_bank_r]) ||
      ((swap_r == SW_LOAD) && swap_last);

  // Pack the lowest word of the line and unpack the arriving one
  always_comb begin
    for (int i = 0; i < WORD_ENTRIES; i++) begin
      ram_wdata[i*ENTRY_W+:ENTRY_W] = {valid_r[i], row_r[i], col_r[i]};
      word_in[i] = ram_rdata[i*ENTRY_W+:ENTRY_W];
    end
  end

  // Address one word of a bank line
  always_comb begin
    ram_en   = 1'b0;
    ram_we   = 1'b0;
    ram_addr = {swap_bank_r, word_r};
    if (swap_r == SW_WRITE) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = {current_bank_r, word_r};
    end else if ((swap_r == SW_READ) && line_ok_r[swap_bank_r]) begin
      ram_en   = 1'b1;
      ram_addr = {swap_bank_r, WORD_SEL_W'(0)};
    end else if ((swap_r == SW_LOAD) && !swap_last) begin
      ram_en   = 1'b1;
      ram_addr = {swap_bank_r, word_r + 1'b1};
    end
  end

  aq_ram_1rw #(
      .DEPTH(BANKS * LINE_WORDS),
      .WIDTH(WORD_W),
      .MACRO(MACRO)
  ) u_lines (
      .clk(clk),
      .i_en(ram_en),
      .i_we(ram_we),
      .i_addr(ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // Sequence the swap
  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      swap_r <= SW_IDLE;
      swap_final_r <= 1'b0;
      load_done_r <= 1'b0;
      word_r <= '0;
    end else begin
      load_done_r <= 1'b0;
      case (swap_r)
        SW_IDLE: begin
          word_r <= '0;
          if (swap_start) begin
            swap_r <= (loaded_r && dirty_r) ? SW_WRITE : SW_READ;
            swap_final_r <= i_final;
          end else if (i_load_valid) begin
            load_done_r <= 1'b1;
          end
        end
        SW_WRITE: begin
          word_r <= swap_last ? '0 : word_r + 1'b1;
          if (swap_last) begin
            swap_r <= SW_READ;
          end
        end
        SW_READ: begin
          if (line_ok_r[swap_bank_r]) begin
            swap_r <= SW_LOAD;
          end else begin
            swap_r <= SW_IDLE;
            load_done_r <= swap_final_r;
          end
        end
        default: begin
          word_r <= word_r + 1'b1;
          if (swap_last) begin
            swap_r <= SW_IDLE;
            load_done_r <= swap_final_r;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (swap_start) begin
      swap_bank_r <= swap_bank;
    end
  end

  assign o_load_done = load_done_r;

  // Shift the line one word down for a write-back or a load
  // A write-back rotates the line through four words, which leaves it in place.
  assign shift = (swap_r == SW_WRITE) || (swap_r == SW_LOAD);

  // Update the match stage
  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      valid_r  <= '0;
      loaded_r <= 1'b0;
      dirty_r  <= 1'b0;
    end else if ((swap_r == SW_READ) && !line_ok_r[swap_bank_r]) begin
      valid_r  <= '0;
      loaded_r <= 1'b1;
      dirty_r  <= 1'b0;
    end else if (shift) begin
      for (int i = 0; i < TOP_SLOT; i++) begin
        valid_r[i] <= valid_r[i+WORD_ENTRIES];
      end
      for (int i = 0; i < WORD_ENTRIES; i++) begin
        valid_r[TOP_SLOT+i] <= (swap_r == SW_LOAD) ? word_in[i].valid : valid_r[i];
      end
      loaded_r <= (swap_r == SW_LOAD) || loaded_r;
      dirty_r  <= 1'b0;
    end else if (promote && !promote_fail) begin
      valid_r <= valid_r & ~promote_mask;
      dirty_r <= 1'b1;
    end else if (insert) begin
      valid_r <= valid_r | free_slot_r;
      dirty_r <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (shift) begin
      for (int i = 0; i < TOP_SLOT; i++) begin
        row_r[i] <= row_r[i+WORD_ENTRIES];
        col_r[i] <= col_r[i+WORD_ENTRIES];
      end
      for (int i = 0; i < WORD_ENTRIES; i++) begin
        row_r[TOP_SLOT+i] <= (swap_r == SW_LOAD) ? word_in[i].row : row_r[i];
        col_r[TOP_SLOT+i] <= (swap_r == SW_LOAD) ? word_in[i].col : col_r[i];
      end
    end else if (insert) begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (free_slot_r[i]) begin
          row_r[i] <= check_row_r;
          col_r[i] <= check_col_r;
        end
      end
    end
  end

  // Find the first free entry a cycle ahead
  // Nothing changes valid_r in the cycle before B holds a fail, because
  // stage A only advances into B while the match stage is quiet.
  always_comb begin
    logic below_full;
    below_full = 1'b1;
    for (int i = 0; i < ENTRIES; i++) begin
      free_slot[i] = !valid_r[i] && below_full;
      below_full   = below_full && valid_r[i];
    end
  end

  always_ff @(posedge clk) begin
    full_r <= &valid_r;
    free_slot_r <= free_slot;
  end

  always_ff @(posedge clk) begin
    if (swap_done) begin
      current_bank_r <= swap_bank_r;
    end
  end

  // Track the free spares of the loaded bank
  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      free_rows_r <= '0;
      free_cols_r <= '0;
    end else if (swap_done) begin
      free_rows_r <= seed_rows_r[swap_bank_r] - must_rows_r[swap_bank_r];
      free_cols_r <= seed_cols_r[swap_bank_r] - must_cols_r[swap_bank_r];
    end else if (add_line && !add_col) begin
      free_rows_r <= free_rows_r - 1'b1;
    end else if (add_line && add_col) begin
      free_cols_r <= free_cols_r - 1'b1;
    end
  end

  // Update the per-bank state
  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      must_rows_r <= '0;
      must_cols_r <= '0;
      unrepairable_r <= '0;
      line_ok_r <= '0;
      sparse_r <= '0;
      for (int b = 0; b < BANKS; b++) begin
        seed_rows_r[b] <= (i_seed[b].rows >= SPARE_ROW_CNT_W'(SPARE_ROWS)) ? '0 :
            SPARE_ROW_CNT_W'(SPARE_ROWS) - i_seed[b].rows;
        seed_cols_r[b] <= (i_seed[b].cols >= SPARE_COL_CNT_W'(SPARE_COLS)) ? '0 :
            SPARE_COL_CNT_W'(SPARE_COLS) - i_seed[b].cols;
      end
    end else begin
      if (swap_r == SW_WRITE) begin
        line_ok_r[current_bank_r] <= 1'b1;
      end
      if (promote_fail || make_dead || bound_fail) begin
        unrepairable_r[current_bank_r] <= 1'b1;
      end
      if (promote && !promote_fail) begin
        sparse_r[current_bank_r] <= sparse_r[current_bank_r] - promote_freed;
      end else if (insert) begin
        sparse_r[current_bank_r] <= sparse_r[current_bank_r] + 1'b1;
      end
      if (add_line && !add_col) begin
        must_rows_r[current_bank_r] <= must_rows_r[current_bank_r] + 1'b1;
      end
      if (add_line && add_col) begin
        must_cols_r[current_bank_r] <= must_cols_r[current_bank_r] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (add_line && !add_col) begin
      must_row_r[current_bank_r][must_rows_r[current_bank_r][ROW_SEL_W-1:0]] <= add_row_addr;
    end
    if (add_line && add_col) begin
      must_col_r[current_bank_r][must_cols_r[current_bank_r][COL_SEL_W-1:0]] <= add_col_addr;
    end
  end

  // Publish the lists and status
  assign o_must_rows = must_rows_r;
  assign o_must_cols = must_cols_r;
  assign o_must_row = must_row_r;
  assign o_must_col = must_col_r;
  assign o_unrepairable = unrepairable_r;
  assign o_sparse = sparse_r;
  assign o_entry_valid = valid_r;
  assign o_free_rows = free_rows_r;
  assign o_free_cols = free_cols_r;
  assign o_idle = !a_valid_r && !b_valid_r && !cascade_busy && (swap_r == SW_IDLE) && !bound_fail;

`ifndef SYNTHESIS
  a_single_commit :
  assert property (@(posedge clk) disable iff (!rst_n) !(b_valid_r && cascade_check));
  a_no_append_in_test :
  assert property (@(posedge clk) disable iff (!rst_n) i_append_valid |-> (i_final && !promote));
  a_b_on_loaded_bank :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid_r |-> loaded_r);
  a_pending_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (pending_r & ~valid_r) == '0);
  a_probe_stalls_a :
  assert property (@(posedge clk) disable iff (!rst_n) p1_valid_r |-> !a_advance);
  a_room_for_line :
  assert property (@(posedge clk) disable iff (!rst_n)
                   add_line |-> (add_col ? (free_cols_r != '0) : (free_rows_r != '0)));
  a_free_rows_match :
  assert property (@(posedge clk) disable iff (!rst_n || i_start)
                   (loaded_r && swap_r == SW_IDLE) |->
                   free_rows_r == seed_rows_r[current_bank_r] - must_rows_r[current_bank_r]);
  a_free_cols_match :
  assert property (@(posedge clk) disable iff (!rst_n || i_start)
                   (loaded_r && swap_r == SW_IDLE) |->
                   free_cols_r == seed_cols_r[current_bank_r] - must_cols_r[current_bank_r]);
  a_free_slot_current :
  assert property (@(posedge clk) disable iff (!rst_n) insert |->
                   ((free_slot_r == (~valid_r & (valid_r + 1'b1))) && (full_r == &valid_r)));
  a_must_copy_current :
  assert property (@(posedge clk) disable iff (!rst_n || i_start) (a_valid_r && !a_stall) |->
                   ((a_must_rows_r == must_rows_r[a_addr_r.bank]) &&
                    (a_must_cols_r == must_cols_r[a_addr_r.bank]) &&
                    (a_must_row_r == must_row_r[a_addr_r.bank]) &&
                    (a_must_col_r == must_col_r[a_addr_r.bank])));
  a_sparse_matches :
  assert property (@(posedge clk) disable iff (!rst_n || i_start)
                   (loaded_r && swap_r == SW_IDLE) |-> sparse_r[current_bank_r] == $countones(
      valid_r
  ));
`endif

endmodule
