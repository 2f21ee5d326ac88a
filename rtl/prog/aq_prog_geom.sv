// Geometry and scramble check

module aq_prog_geom
  import aq_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the geometry, the scrambles and the refresh timing are checked
    input  cfg_t             i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic             o_geom_bad,
    output logic             o_scramble_bad,
    output logic             o_refresh_bad,
    output logic [ROW_W-1:0] o_row_over_mask,
    output logic [COL_W-1:0] o_col_over_mask
);

  logic geom_bad;
  logic scramble_bad;
  logic [ROW_W-1:0] row_over_mask;
  logic [COL_W-1:0] col_over_mask;

  // Check bit counts, permutations and masks
  always_comb begin
    logic [31:0] row_seen;
    logic [ 7:0] col_seen;
    logic [31:0] row_need;
    logic [ 7:0] col_need;
    geom_bad = (i_cfg.row_bits == '0) || (i_cfg.row_bits > ROW_BITS_W'(ROW_W)) ||
        (i_cfg.col_bits > COL_BITS_W'(COL_W)) || ({1'b0, i_cfg.banks_m1} >= (BANK_W + 1)'(BANKS));
    scramble_bad = 1'b0;
    row_seen = '0;
    col_seen = '0;
    row_over_mask = '0;
    col_over_mask = '0;
    for (int i = 0; i < ROW_W; i++) begin
      if (ROW_BITS_W'(i) < i_cfg.row_bits) begin
        row_seen[i_cfg.scramble.row_perm[i]] = 1'b1;
        if (i_cfg.scramble.row_perm[i] >= i_cfg.row_bits) begin
          scramble_bad = 1'b1;
        end
      end else begin
        row_over_mask[i] = 1'b1;
        if (i_cfg.scramble.row_xor[i]) begin
          scramble_bad = 1'b1;
        end
      end
    end
    for (int i = 0; i < COL_W; i++) begin
      if (COL_BITS_W'(i) < i_cfg.col_bits) begin
        col_seen[i_cfg.scramble.col_perm[i]] = 1'b1;
        if (i_cfg.scramble.col_perm[i] >= i_cfg.col_bits) begin
          scramble_bad = 1'b1;
        end
      end else begin
        col_over_mask[i] = 1'b1;
        if (i_cfg.scramble.col_xor[i]) begin
          scramble_bad = 1'b1;
        end
      end
    end
    row_need = ~(32'hFFFF_FFFF << i_cfg.row_bits);
    col_need = ~(8'hFF << i_cfg.col_bits);
    if ((row_seen != row_need) || (col_seen != col_need)) begin
      scramble_bad = 1'b1;
    end
  end

  // Refresh interval against one whole refresh and an activation, with room for the pipeline
  always_comb begin
    logic [T_RFC_W+2:0] need;
    need = (T_RFC_W + 3)'(i_cfg.timing.t_rfc) + (T_RFC_W + 3)'(i_cfg.timing.t_rp)
        + (T_RFC_W + 3)'((i_cfg.timing.t_ras > i_cfg.timing.t_wr) ? i_cfg.timing.t_ras
        : i_cfg.timing.t_wr) + (T_RFC_W + 3)'(i_cfg.timing.t_rcd) + (T_RFC_W + 3)'(16);
    o_refresh_bad = (i_cfg.timing.t_refi != '0) && (i_cfg.timing.t_refi < T_REFI_W'(need));
  end

  assign o_geom_bad = geom_bad;
  assign o_scramble_bad = scramble_bad;
  assign o_row_over_mask = row_over_mask;
  assign o_col_over_mask = col_over_mask;

endmodule
