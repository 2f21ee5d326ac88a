// Address generator cover points

module aq_cov_agen
  import aq_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input logic   i_sweep_valid,
    input logic   i_sweep_ready,
    input sweep_t i_sweep
);

  covergroup cg_sweep with function sample (sweep_t sweep);
    cp_sel: coverpoint sweep.sel {
      bins all = {SEL_ALL};
      bins by_class = {SEL_CLASS};
      bins class_changed = {SEL_CLASS_CHANGED};
      bins group = {SEL_GROUP};
      bins wl_tc = {SEL_WL_TC};
      bins wl_non_tc = {SEL_WL_NON_TC};
      bins half_upper = {SEL_HALF_UPPER};
      bins half_lower = {SEL_HALF_LOWER};
      bins one_per_wl = {SEL_ONE_PER_WL};
      bins wl_first_tc = {SEL_WL_FIRST_TC};
      bins wl_last_tc = {SEL_WL_LAST_TC};
      bins changed_bases = {SEL_CHANGED_BASES};
    }
    cp_class_fn: coverpoint sweep.class_fn {
      bins none = {CFN_NONE};
      bins tile5 = {CFN_TILE5};
      bins two_group = {CFN_TWO_GROUP};
      bins delta = {CFN_DELTA};
      bins nltf = {CFN_NLTF};
      bins checkerboard = {CFN_CHECKER};
      bins row_stripe = {CFN_ROW_STRIPE};
      bins col_stripe = {CFN_COL_STRIPE};
      bins res_open = {CFN_RES_OPEN};
    }
    cp_order: coverpoint sweep.order {
      bins row = {ORDER_ROW}; bins col = {ORDER_COL}; bins zigzag = {ORDER_ZIGZAG};
    }
  endgroup

  cg_sweep sweep_cov = new();

  // Sample through arguments, because Verilator resolves a covergroup's own signal references
  // to one instance of the module and would count that instance for every channel
  always @(posedge clk) begin
    if (rst_n && i_sweep_valid && i_sweep_ready) sweep_cov.sample(i_sweep);
  end

endmodule

bind aq_agen aq_cov_agen u_cov_agen (
    .clk          (clk),
    .rst_n        (rst_n),
    .i_sweep_valid(i_sweep_valid),
    .i_sweep_ready(o_sweep_ready),
    .i_sweep      (i_sweep)
);
