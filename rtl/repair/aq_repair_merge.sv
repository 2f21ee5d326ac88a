// Repair record merge

module aq_repair_merge
  import aq_pkg::*;
(
    input  rep_rec_t    [         SPARES-1:0] i_line,
    input  logic        [         SPARES-1:0] i_damaged,
    input  bank_alloc_t                       i_alloc,
    input  logic        [                3:0] i_spare,
    output logic                              o_entry_valid,
    output logic                              o_free_found,
    output rep_rec_t    [         SPARES-1:0] o_line,
    output logic        [SPARE_ROW_CNT_W-1:0] o_rows,
    output logic        [SPARE_COL_CNT_W-1:0] o_cols
);

  localparam int unsigned SPARE_W = 4;

  logic entry_valid;
  logic entry_is_col;
  logic [ROW_W-1:0] entry_addr;
  logic free_found;
  logic [SPARE_W-1:0] free_slot;
  rep_rec_t [SPARES-1:0] merged;
  logic [SPARE_ROW_CNT_W-1:0] rows;
  logic [SPARE_COL_CNT_W-1:0] cols;

  // Select the allocation entry
  always_comb begin
    entry_is_col = (i_spare >= SPARE_W'(SPARE_ROWS));
    entry_valid  = 1'b0;
    entry_addr   = '0;
    if (!entry_is_col) begin
      entry_valid = (SPARE_ROW_CNT_W'(i_spare) < i_alloc.rows);
      entry_addr  = i_alloc.row_addr[i_spare[2:0]];
    end else begin
      entry_valid = (SPARE_COL_CNT_W'(i_spare - SPARE_W'(SPARE_ROWS)) < i_alloc.cols);
      entry_addr  = ROW_W'(i_alloc.col_addr[i_spare[1:0]]);
    end
  end

  // Retire the old spares of the address and place the new record
  always_comb begin
    merged = i_line;
    free_found = 1'b0;
    free_slot = '0;
    for (int s = SPARES - 1; s >= 0; s--) begin
      if ((s >= SPARE_ROWS) == entry_is_col) begin
        if (i_line[s].valid && !i_line[s].retired && (i_line[s].addr == entry_addr)) begin
          merged[s].retired = 1'b1;
        end
        if (!i_line[s].valid && !i_damaged[s]) begin
          free_found = 1'b1;
          free_slot  = SPARE_W'(s);
        end
      end
    end
    if (free_found) begin
      merged[free_slot].valid   = 1'b1;
      merged[free_slot].retired = 1'b0;
      merged[free_slot].addr    = entry_addr;
    end
  end

  // Count spares in use
  always_comb begin
    rows = '0;
    cols = '0;
    for (int s = 0; s < SPARE_ROWS; s++) begin
      rows = rows + SPARE_ROW_CNT_W'(i_line[s].valid || i_damaged[s]);
    end
    for (int s = SPARE_ROWS; s < SPARES; s++) begin
      cols = cols + SPARE_COL_CNT_W'(i_line[s].valid || i_damaged[s]);
    end
  end

  assign o_entry_valid = entry_valid;
  assign o_free_found = free_found;
  assign o_line = merged;
  assign o_rows = rows;
  assign o_cols = cols;

endmodule
