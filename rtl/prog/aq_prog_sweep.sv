// Empty sweep probe

module aq_prog_sweep
  import aq_pkg::*;
  import aq_agen_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the row count and the folded flag are read
    input  cfg_t       i_cfg,
    // Only the sweep fields of the header are read
    input  insn_elem_t i_elem,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       i_load,
    output logic       o_valid,
    output logic       o_empty
);

  localparam int unsigned SPAN_W = 5;
  localparam int unsigned ROWS = 20;

  // One row window per conjugate type
  typedef struct packed {
    logic              rows_in;
    logic [1:0]        row2;
    logic [RES_W-1:0]  row5;
    logic [SPAN_W-1:0] row_span;
  } window_t;

  logic                     load_r;
  logic                     ready_r;
  sel_e                     sel_r;
  logic        [       3:0] sel_arg_r;
  class_fn_e                class_fn_r;
  logic        [ ROW_W-1:0] row_lo_r;
  logic        [ ROW_W-1:0] row_hi_r;
  logic        [ COL_W-1:0] col_lo_r;
  logic        [ COL_W-1:0] col_hi_r;
  logic        [       1:0] col2_r;
  logic        [ RES_W-1:0] col5_r;
  logic        [SPAN_W-1:0] col_span_r;
  window_t     [       1:0] window_r;
  window_t     [       1:0] window_nxt;
  agen_sweep_t [       1:0] probe;
  logic                     found;

  // Saturated distance, 31 standing for 31 or more
  function automatic logic [SPAN_W-1:0] span_of(input logic [ROW_W-1:0] low,
                                                input logic [ROW_W-1:0] high);
    logic [ROW_W-1:0] span;
    span = high - low;
    return (|span[ROW_W-1:SPAN_W]) ? '1 : span[SPAN_W-1:0];
  endfunction

  // Take the sweep fields of the header
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_r  <= 1'b0;
      ready_r <= 1'b0;
    end else begin
      load_r  <= i_load;
      ready_r <= load_r || (ready_r && !i_load);
    end
  end

  always_ff @(posedge clk) begin
    if (i_load) begin
      sel_r      <= i_elem.sel;
      sel_arg_r  <= i_elem.sel_arg;
      class_fn_r <= i_elem.class_fn;
      row_lo_r   <= i_elem.row_lo;
      row_hi_r   <= i_elem.row_hi;
      col_lo_r   <= i_elem.col_lo;
      col_hi_r   <= i_elem.col_hi;
    end
  end

  // Clip the rows to the selection's limits as the address generator does
  always_comb begin
    logic [ROW_W-1:0] row_max;
    logic [ROW_W-1:0] half;
    row_range_t rows;

    for (int i = 0; i < ROW_W; i++) row_max[i] = (i < int'(i_cfg.row_bits));
    half = (row_max >> 1) + ROW_W'(1);
    for (int t = 0; t < 2; t++) begin
      rows = selected_rows(sel_r, sel_arg_r[3:2], t[0], row_max, half, row_lo_r, row_hi_r);
      window_nxt[t].rows_in = (rows.low <= rows.high);
      window_nxt[t].row2 = rows.low[1:0];
      window_nxt[t].row5 = mod5(rows.low);
      window_nxt[t].row_span = span_of(rows.low, rows.high);
    end
  end

  always_ff @(posedge clk) begin
    if (load_r) begin
      window_r   <= window_nxt;
      col2_r     <= col_lo_r[1:0];
      col5_r     <= mod5(ROW_W'(col_lo_r));
      col_span_r <= span_of(ROW_W'(col_lo_r), ROW_W'(col_hi_r));
    end
  end

  // Look for a selected word in the first 20 rows and 5 columns of each window. A tiled class
  // under a row filter over fewer than 5 columns repeats only every 20 rows.
  always_comb begin
    logic [RES_W-1:0] row5;
    logic [1:0] row2;
    logic [RES_W-1:0] col5;
    logic [1:0] col2;
    logic [CLASS_W-1:0] cell_class;
    logic cell_ok;

    found = 1'b0;
    for (int t = 0; t < 2; t++) begin
      probe[t] = '0;
      probe[t].sel = sel_r;
      probe[t].sel_arg = sel_arg_r;
      probe[t].tc_type = t[0];
      for (int i = 0; i < ROWS; i++) begin
        row5 = step5(window_r[t].row5, 1'b0, 4'(i % LOOK));
        row2 = window_r[t].row2 + 2'(i);
        for (int j = 0; j < LOOK; j++) begin
          col5 = step5(col5_r, 1'b0, 4'(j));
          col2 = col2_r + 2'(j);
          cell_class = class_of(class_fn_r, i_cfg.folded, row5, row2, col5, col2);
          unique case (sel_r)
            SEL_CLASS: cell_ok = (cell_class == sel_arg_r);
            SEL_GROUP: cell_ok = (cell_class[3:2] == sel_arg_r[1:0]);
            SEL_ALL, SEL_CLASS_CHANGED, SEL_CHANGED_BASES: cell_ok = 1'b1;
            default: begin
              cell_ok = (sel_arg_r[1:0] == 2'd0) || (sel_arg_r[1:0] == 2'd3)
                  || (cell_class[1] == t[0]);
            end
          endcase
          if (window_r[t].rows_in && (window_r[t].row_span >= SPAN_W'(i))
              && (col_span_r >= SPAN_W'(j)) && row_selected(
                  probe[t], row2
              ) && cell_ok) begin
            found = 1'b1;
          end
        end
      end
    end
  end

  assign o_valid = ready_r && !load_r;
  assign o_empty = !found;

endmodule
