// Analyzer spare allocator

module aq_ra_alloc
  import aq_pkg::*;
#(
    parameter int unsigned ENTRIES = SPARSE_ENTRIES,
    parameter int unsigned SLOT_W = $clog2(ENTRIES),
    parameter int unsigned NODE_BUDGET = 4096,
    parameter int unsigned NODE_W = $clog2(NODE_BUDGET + SPARES + 2)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       i_start,
    input  logic                       i_abort,
    input  logic [        ENTRIES-1:0] i_valid,
    input  logic [SPARE_ROW_CNT_W-1:0] i_free_rows,
    input  logic [SPARE_COL_CNT_W-1:0] i_free_cols,
    output logic                       o_probe_valid,
    output logic [         SLOT_W-1:0] o_probe_slot,
    input  logic                       i_probe_valid,
    input  logic [        ENTRIES-1:0] i_probe_row_eq,
    input  logic [        ENTRIES-1:0] i_probe_col_eq,
    output logic                       o_append_valid,
    output logic                       o_append_col,
    output logic [         SLOT_W-1:0] o_append_slot,
    output logic                       o_done,
    output logic                       o_found,
    output logic [         NODE_W-1:0] o_nodes
);

  localparam int unsigned DEPTH_W = $clog2(SPARES + 2);
  localparam int unsigned LEVELS = SPARES + 1;

  typedef enum logic [2:0] {
    AL_IDLE   = 3'd0,
    AL_NODE   = 3'd1,
    AL_WAIT   = 3'd2,
    AL_BRANCH = 3'd3,
    AL_BACK   = 3'd4,
    AL_EMIT   = 3'd5,
    AL_DONE   = 3'd6
  } alloc_e;

  typedef enum logic [1:0] {
    PH_ROW  = 2'd0,
    PH_COL  = 2'd1,
    PH_DONE = 2'd2
  } phase_e;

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

  alloc_e state_r;
  logic [DEPTH_W-1:0] depth_r;
  logic [LEVELS-1:0][ENTRIES-1:0] mask_r;
  logic [SPARES-1:0][SLOT_W-1:0] slot_r;
  logic [SPARES-1:0] choice_col_r;
  phase_e [SPARES-1:0] phase_r;
  logic [SPARE_ROW_CNT_W-1:0] rows_used_r;
  logic [SPARE_COL_CNT_W-1:0] cols_used_r;
  logic [SPARE_ROW_CNT_W-1:0] free_rows_r;
  logic [SPARE_COL_CNT_W-1:0] free_cols_r;
  logic [ENTRIES-1:0] row_vec_r;
  logic [ENTRIES-1:0] col_vec_r;
  logic [DEPTH_W-1:0] best_cost_r;
  logic [SPARES-1:0][SLOT_W-1:0] best_slot_r;
  logic [SPARES-1:0] best_col_r;
  logic found_r;
  logic [NODE_W-1:0] nodes_r;
  logic [DEPTH_W-1:0] emit_r;
  logic probe_r;
  logic [SLOT_W-1:0] probe_slot_r;

  logic [ENTRIES-1:0] uncovered;
  logic [DEPTH_W-1:0] parent;
  logic rows_left;
  logic cols_left;
  logic [DEPTH_W-1:0] next_cost;

  assign uncovered = i_valid & ~mask_r[depth_r];
  assign rows_left = rows_used_r < free_rows_r;
  assign cols_left = cols_used_r < free_cols_r;
  assign parent = depth_r - 1'b1;
  assign next_cost = depth_r + 1'b1;

  // Walk the search tree
  always_ff @(posedge clk) begin
    if (!rst_n || i_abort) begin
      state_r <= AL_IDLE;
      depth_r <= '0;
      rows_used_r <= '0;
      cols_used_r <= '0;
      best_cost_r <= '0;
      found_r <= 1'b0;
      nodes_r <= '0;
      emit_r <= '0;
      probe_r <= 1'b0;
    end else begin
      probe_r <= 1'b0;
      case (state_r)
        AL_IDLE: begin
          if (i_start) begin
            state_r <= AL_NODE;
            depth_r <= '0;
            mask_r[0] <= '0;
            rows_used_r <= '0;
            cols_used_r <= '0;
            free_rows_r <= i_free_rows;
            free_cols_r <= i_free_cols;
            best_cost_r <= DEPTH_W'(LEVELS);
            found_r <= 1'b0;
            nodes_r <= '0;
          end
        end

        AL_NODE: begin
          nodes_r <= nodes_r + 1'b1;
          if (uncovered == '0) begin
            // Keep the cheaper cover
            if (depth_r < best_cost_r) begin
              best_cost_r <= depth_r;
              best_slot_r <= slot_r;
              best_col_r <= choice_col_r;
              found_r <= 1'b1;
            end
            state_r <= AL_BACK;
          end else if (nodes_r >= NODE_W'(NODE_BUDGET - 1)) begin
            // Leaves count without this check, so the count can pass the
            // budget by a few nodes and the test must not be an equality.
            state_r <= AL_EMIT;
            emit_r  <= '0;
          end else if ((next_cost >= best_cost_r) || !(rows_left || cols_left)) begin
            state_r <= AL_BACK;
          end else begin
            slot_r[depth_r] <= first_one(uncovered);
            phase_r[depth_r] <= PH_ROW;
            probe_r <= 1'b1;
            probe_slot_r <= first_one(uncovered);
            state_r <= AL_WAIT;
          end
        end

        AL_WAIT: begin
          if (i_probe_valid) begin
            row_vec_r <= i_probe_row_eq;
            col_vec_r <= i_probe_col_eq;
            state_r   <= AL_BRANCH;
          end
        end

        AL_BRANCH: begin
          if (phase_r[depth_r] == PH_ROW) begin
            phase_r[depth_r] <= PH_COL;
            if (rows_left) begin
              choice_col_r[depth_r] <= 1'b0;
              mask_r[next_cost] <= mask_r[depth_r] | row_vec_r;
              rows_used_r <= rows_used_r + 1'b1;
              depth_r <= next_cost;
              state_r <= AL_NODE;
            end
          end else begin
            phase_r[depth_r] <= PH_DONE;
            if (cols_left && (next_cost < best_cost_r)) begin
              choice_col_r[depth_r] <= 1'b1;
              mask_r[next_cost] <= mask_r[depth_r] | col_vec_r;
              cols_used_r <= cols_used_r + 1'b1;
              depth_r <= next_cost;
              state_r <= AL_NODE;
            end else begin
              state_r <= AL_BACK;
            end
          end
        end

        AL_BACK: begin
          if (depth_r == '0) begin
            state_r <= AL_EMIT;
            emit_r  <= '0;
          end else begin
            depth_r <= parent;
            if (choice_col_r[parent]) begin
              cols_used_r <= cols_used_r - 1'b1;
            end else begin
              rows_used_r <= rows_used_r - 1'b1;
            end

            // Fetch the column vector again only if the column branch can still pay off
            if ((phase_r[parent] == PH_COL) && cols_left && (depth_r < best_cost_r)) begin
              probe_r <= 1'b1;
              probe_slot_r <= slot_r[parent];
              state_r <= AL_WAIT;
            end
          end
        end

        AL_EMIT: begin
          if (!found_r || (emit_r == best_cost_r)) begin
            state_r <= AL_DONE;
          end else begin
            emit_r <= emit_r + 1'b1;
          end
        end

        default: begin
          state_r <= AL_IDLE;
        end
      endcase
    end
  end

  assign o_probe_valid = probe_r;
  assign o_probe_slot = probe_slot_r;
  assign o_append_valid = (state_r == AL_EMIT) && found_r && (emit_r != best_cost_r);
  assign o_append_col = best_col_r[emit_r[$clog2(SPARES)-1:0]];
  assign o_append_slot = best_slot_r[emit_r[$clog2(SPARES)-1:0]];
  assign o_done = (state_r == AL_DONE);
  assign o_found = found_r;
  assign o_nodes = nodes_r;

`ifndef SYNTHESIS
  a_depth_bound :
  assert property (@(posedge clk) disable iff (!rst_n) depth_r <= DEPTH_W'(SPARES));
  a_rows_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (state_r != AL_IDLE) |-> rows_used_r <= free_rows_r);
  a_cols_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (state_r != AL_IDLE) |-> cols_used_r <= free_cols_r);
  a_nodes_bound :
  assert property (@(posedge clk) disable iff (!rst_n) nodes_r <= NODE_W'(NODE_BUDGET + LEVELS));
  a_probe_answered :
  assert property (@(posedge clk) disable iff (!rst_n || i_abort) o_probe_valid |-> ##2 i_probe_valid);
`endif

endmodule
