// Address generator types and class functions

package aq_agen_pkg;
  import aq_pkg::*;

  localparam int unsigned LOOK = 5;
  localparam int unsigned RES_W = 3;

  // Sweep after setup, in visiting terms
  typedef struct packed {
    order_e             order;
    logic               down;
    sel_e               sel;
    logic [3:0]         sel_arg;
    logic [CLASS_W-1:0] changed;
    class_fn_e          class_fn;
    logic               folded;
    logic               one_per_wl;
    logic               tc_type;
    logic [BANK_W-1:0]  bank_first;
    logic [BANK_W-1:0]  bank_last;
    logic [ROW_W-1:0]   row_lo;
    logic [ROW_W-1:0]   row_hi;
    logic [COL_W-1:0]   col_lo;
    logic [COL_W-1:0]   col_hi;
    logic [RES_W-1:0]   row_lo5;
    logic [RES_W-1:0]   row_hi5;
    logic [RES_W-1:0]   col_lo5;
    logic [RES_W-1:0]   col_hi5;
    logic               rows_empty;
    logic [ROW_W-1:0]   row_max;
    logic [COL_W-1:0]   col_max;
    logic [ROW_W-1:0]   half;
    logic [ROW_W-1:0]   first_tc;
    logic [ROW_W-1:0]   last_tc;
    logic [ROW_W-1:0]   fallback_row;
    logic [COL_W-1:0]   fallback_col;
    logic [RES_W-1:0]   fallback_row5;
    logic [RES_W-1:0]   fallback_col5;
  } agen_sweep_t;

  localparam int unsigned KEYS = 20;
  localparam int unsigned KEY_W = 5;
  localparam int unsigned FIRST_W = 4;

  // Per-sweep lookup tables, indexed by residue keys
  typedef struct packed {
    logic                         tile5;
    logic [KEYS-1:0][LOOK-1:0]    col_mask;
    logic [LOOK-1:0][LOOK-1:0]    row_mask;
    logic [KEYS-1:0][FIRST_W-1:0] first_col;
    logic [LOOK-1:0][FIRST_W-1:0] first_row;
    logic [KEYS-1:0][2:0]         last_off;
    logic [ROW_W-1:0]             lines;
    logic [ROW_W-1:0]             inner_start;
    logic [ROW_W-1:0]             inner_span;
    logic [LOOK-1:0][RES_W-1:0]   inner_res_at;
    logic [RES_W-1:0]             line_start_res;
    logic [ROW_W-1:0]             line_start;
    logic [RES_W-1:0]             col_start_res;
    logic [RES_W-1:0]             col_end_res;
    logic [RES_W-1:0]             row_start_res;
    logic                         near_upper_in;
    logic                         near_lower_in;
    logic                         far_upper_in;
    logic                         far_lower_in;
  } agen_table_t;

  // Step a residue of period 4 or 5 by a small signed distance
  function automatic logic [RES_W-1:0] step_res(input logic [RES_W-1:0] base, input logic down,
                                                input logic [3:0] distance, input logic five);
    logic [RES_W-1:0] result;
    logic [1:0] low;
    low = down ? base[1:0] - distance[1:0] : base[1:0] + distance[1:0];
    if (five) result = step5(base, down, distance);
    else result = {1'b0, low};
    return result;
  endfunction

  // Table key of a row from its residue and low bits
  function automatic logic [KEY_W-1:0] row_key(input logic five, input logic [RES_W-1:0] res,
                                               input logic [1:0] low);
    return five ? KEY_W'({res, 2'b00}) + KEY_W'(low) : KEY_W'(low);
  endfunction

  // Position handed from the walker to the token stages
  typedef struct packed {
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  prow;
    logic [COL_W-1:0]  pcol;
    logic [RES_W-1:0]  prow5;
    logic [RES_W-1:0]  pcol5;
    logic              last;
    logic              empty;
  } walk_pos_t;

  // Residue of a small value modulo 5
  function automatic logic [RES_W-1:0] fold5(input logic [4:0] value);
    logic [4:0] rest;
    rest = value;
    if (rest >= 5'd15) rest = rest - 5'd15;
    if (rest >= 5'd10) rest = rest - 5'd10;
    if (rest >= 5'd5) rest = rest - 5'd5;
    return rest[RES_W-1:0];
  endfunction

  // Residue of an address modulo 5 by nibble sums, since 16 is 1 modulo 5
  function automatic logic [RES_W-1:0] mod5(input logic [ROW_W-1:0] value);
    logic [5:0] sum;
    logic [4:0] folded;
    sum = 6'(value[3:0]) + 6'(value[7:4]) + 6'(value[11:8]) + 6'(value[15:12]) + 6'(value[16]);
    folded = 5'(sum[3:0]) + 5'(sum[5:4]);
    return fold5(folded);
  endfunction

  // Step a residue by a small signed distance
  function automatic logic [RES_W-1:0] step5(input logic [RES_W-1:0] base, input logic down,
                                             input logic [3:0] distance);
    logic [4:0] up_sum;
    logic [4:0] down_sum;
    up_sum   = 5'(base) + 5'(distance);
    down_sum = 5'(base) + 5'd10 - 5'(distance);
    return fold5(down ? down_sum : up_sum);
  endfunction

  // First and last T-C word lines of the array
  function automatic logic [ROW_W-1:0] first_tc_row(input logic [ROW_W-1:0] row_max,
                                                    input logic tc_type);
    return ROW_W'({tc_type, 1'b0}) & row_max;
  endfunction

  function automatic logic [ROW_W-1:0] last_tc_row(input logic [ROW_W-1:0] row_max,
                                                   input logic tc_type);
    return ((row_max & ~ROW_W'(2)) | ROW_W'({tc_type, 1'b0})) & row_max;
  endfunction

  typedef struct packed {
    logic [ROW_W-1:0] low;
    logic [ROW_W-1:0] high;
  } row_range_t;

  // Clip a sweep's rows to the row limits of its selection
  function automatic row_range_t selected_rows(
      input sel_e sel, input logic [1:0] row_filter, input logic tc_type,
      input logic [ROW_W-1:0] row_max, input logic [ROW_W-1:0] half, input logic [ROW_W-1:0] row_lo,
      input logic [ROW_W-1:0] row_hi);
    logic [ROW_W-1:0] first_tc;
    logic [ROW_W-1:0] last_tc;
    logic pair;
    row_range_t rows;

    first_tc = first_tc_row(row_max, tc_type);
    last_tc = last_tc_row(row_max, tc_type);
    pair = (row_filter == 2'd1);
    rows.low = row_lo;
    rows.high = row_hi;
    unique case (sel)
      SEL_HALF_UPPER: if (rows.low < half) rows.low = half;
      SEL_HALF_LOWER: if (rows.high > half - ROW_W'(1)) rows.high = half - ROW_W'(1);
      SEL_WL_FIRST_TC: begin
        if (rows.low < first_tc) rows.low = first_tc;
        if (rows.high > first_tc + ROW_W'(pair)) rows.high = first_tc + ROW_W'(pair);
      end
      SEL_WL_LAST_TC: begin
        if (rows.low < last_tc - ROW_W'(pair)) rows.low = last_tc - ROW_W'(pair);
        if (rows.high > last_tc) rows.high = last_tc;
      end
      default: ;
    endcase
    return rows;
  endfunction

  // Cell class of a position given by its residues
  function automatic logic [CLASS_W-1:0] class_of(
      input class_fn_e class_fn, input logic folded, input logic [RES_W-1:0] row5,
      input logic [1:0] row2, input logic [RES_W-1:0] col5, input logic [1:0] col2);
    logic [  RES_W-1:0] tile;
    logic [CLASS_W-1:0] cell_class;
    tile = fold5(5'({row5, 1'b0}) + 5'(col5));
    unique case (class_fn)
      CFN_TILE5: begin
        unique case (tile)
          3'd0: cell_class = 4'd3;
          3'd1: cell_class = 4'd1;
          3'd2: cell_class = 4'd0;
          3'd3: cell_class = 4'd2;
          default: cell_class = 4'd4;
        endcase
      end
      CFN_TWO_GROUP, CFN_NLTF: cell_class = {1'b0, row2[0] ^ col2[0], row2[0], row2[1] ^ col2[1]};
      CFN_DELTA: cell_class = {2'b0, row2[1], col2[0] ^ ~(row2[1] ^ row2[0])};
      CFN_CHECKER: cell_class = {3'b0, row2[0] ^ col2[0]};
      CFN_ROW_STRIPE: cell_class = {3'b0, row2[0]};
      CFN_COL_STRIPE: cell_class = {3'b0, col2[0]};
      // Groups alternate in sense-amplifier level, so a folded 2-3 word line inverts its group
      CFN_RES_OPEN: cell_class = {2'b0, row2[0], row2[0] ^ col2[0] ^ (folded & row2[1])};
      default: cell_class = '0;
    endcase
    return cell_class;
  endfunction

  // Cell part of the selection
  // Each selection reads only some of the sweep fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic cell_selected(input agen_sweep_t sweep, input logic [RES_W-1:0] row5,
                                         input logic [1:0] row2, input logic [RES_W-1:0] col5,
                                         input logic [1:0] col2);
    logic [CLASS_W-1:0] cell_class;
    logic selected;
    cell_class = class_of(sweep.class_fn, sweep.folded, row5, row2, col5, col2);
    unique case (sweep.sel)
      SEL_ALL: selected = 1'b1;
      SEL_CLASS: selected = (cell_class == sweep.sel_arg);
      SEL_CLASS_CHANGED: selected = (cell_class == sweep.changed);
      SEL_GROUP: selected = (cell_class[3:2] == sweep.sel_arg[1:0]);
      SEL_CHANGED_BASES:
      selected = (cell_class == sweep.changed) || (cell_class[2] != sweep.changed[2]);
      default: begin
        unique case (sweep.sel_arg[1:0])
          2'd1: selected = (cell_class == sweep.changed);
          2'd2: selected = (cell_class == (sweep.changed ^ 4'd1));
          default: selected = 1'b1;
        endcase
      end
    endcase
    return selected;
  endfunction

  // Row-type part of the selection
  function automatic logic row_selected(input agen_sweep_t sweep, input logic [1:0] row2);
    logic tc_row;
    logic selected;
    tc_row = (row2[1] == sweep.tc_type);
    unique case (sweep.sel)
      SEL_WL_TC, SEL_WL_NON_TC: begin
        selected = (tc_row == (sweep.sel == SEL_WL_TC));
        if (sweep.sel_arg[3:2] == 2'd1) selected = selected && !row2[0];
        if (sweep.sel_arg[3:2] == 2'd2) selected = selected && row2[0];
      end
      SEL_HALF_UPPER, SEL_HALF_LOWER, SEL_ONE_PER_WL: begin
        unique case (sweep.sel_arg[3:2])
          2'd1: selected = tc_row;
          2'd2: selected = !tc_row;
          2'd3: selected = tc_row && row2[0];
          default: selected = 1'b1;
        endcase
      end
      default: selected = 1'b1;
    endcase
    return selected;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
