// Scheduler cover points

module aq_cov_sched
  import aq_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     i_row_valid,
    input logic     i_row_ready,
    input row_cmd_e i_row_cmd,
    input logic     i_col_valid,
    input logic     i_col_ready,
    input col_cmd_e i_col_cmd,
    input logic     i_col_pair,
    input logic     i_refresh_due,
    input logic     i_pausing,
    input logic     i_reread_valid,
    input logic     i_broken_pair
);

  covergroup cg_row with function sample (row_cmd_e row_cmd);
    cp_row_cmd: coverpoint row_cmd {
      bins act = {ROW_ACT}; bins pre = {ROW_PRE}; bins prea = {ROW_PREA}; bins ref_cmd = {ROW_REF};
    }
  endgroup

  covergroup cg_col with function sample (col_cmd_e col_cmd, logic col_pair);
    cp_col_cmd: coverpoint col_cmd {bins rd = {COL_RD}; bins wr = {COL_WR};}
    cp_pair: coverpoint col_pair {bins pair = {1};}
  endgroup

  // Refresh owed, pause and re-read classing in the same cycle, pairwise
  covergroup cg_overlap with function sample (logic refresh_due, logic pausing, logic reread_valid);
    cp_refresh: coverpoint refresh_due {bins due = {1};}
    cp_pause: coverpoint pausing {bins pausing = {1};}
    cp_reread: coverpoint reread_valid {bins classing = {1};}
    refresh_x_pause: cross cp_refresh, cp_pause;
    refresh_x_reread: cross cp_refresh, cp_reread;
    pause_x_reread: cross cp_pause, cp_reread;
  endgroup

  covergroup cg_backpressure with function sample (logic broken_pair);
    cp_broken_pair: coverpoint broken_pair {bins broken = {1};}
  endgroup

  cg_row row_cov = new();
  cg_col col_cov = new();
  cg_overlap overlap_cov = new();
  cg_backpressure backpressure_cov = new();

  // Sample through arguments, because Verilator resolves a covergroup's own signal references
  // to one instance of the module and would count that instance for every channel
  always @(posedge clk) begin
    if (rst_n) begin
      if (i_row_valid && i_row_ready) row_cov.sample(i_row_cmd);
      if (i_col_valid && i_col_ready) col_cov.sample(i_col_cmd, i_col_pair);
      overlap_cov.sample(i_refresh_due, i_pausing, i_reread_valid);
      backpressure_cov.sample(i_broken_pair);
    end
  end

endmodule

bind aq_sched aq_cov_sched u_cov_sched (
    .clk           (clk),
    .rst_n         (rst_n),
    .i_row_valid   (o_row_valid),
    .i_row_ready   (i_row_ready),
    .i_row_cmd     (o_row_cmd),
    .i_col_valid   (o_col_valid),
    .i_col_ready   (i_col_ready),
    .i_col_cmd     (o_col_cmd),
    .i_col_pair    (o_col_pair),
    .i_refresh_due (refresh_due),
    .i_pausing     (pausing),
    .i_reread_valid(i_reread_valid),
    .i_broken_pair (o_broken_pair)
);
