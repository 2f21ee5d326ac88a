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

  covergroup cg_row @(posedge clk iff (rst_n && i_row_valid && i_row_ready));
    cp_row_cmd: coverpoint i_row_cmd {
      bins act = {ROW_ACT};
      bins pre = {ROW_PRE};
      bins prea = {ROW_PREA};
      bins ref_cmd = {ROW_REF};
    }
  endgroup

  covergroup cg_col @(posedge clk iff (rst_n && i_col_valid && i_col_ready));
    cp_col_cmd: coverpoint i_col_cmd {
      bins rd = {COL_RD};
      bins wr = {COL_WR};
    }
    cp_pair: coverpoint i_col_pair {bins pair = {1};}
  endgroup

  // Refresh owed, pause and re-read classing in the same cycle, pairwise
  covergroup cg_overlap @(posedge clk iff rst_n);
    cp_refresh: coverpoint i_refresh_due {bins due = {1};}
    cp_pause: coverpoint i_pausing {bins pausing = {1};}
    cp_reread: coverpoint i_reread_valid {bins classing = {1};}
    refresh_x_pause: cross cp_refresh, cp_pause;
    refresh_x_reread: cross cp_refresh, cp_reread;
    pause_x_reread: cross cp_pause, cp_reread;
  endgroup

  covergroup cg_backpressure @(posedge clk iff rst_n);
    cp_broken_pair: coverpoint i_broken_pair {bins broken = {1};}
  endgroup

  cg_row row_cov = new();
  cg_col col_cov = new();
  cg_overlap overlap_cov = new();
  cg_backpressure backpressure_cov = new();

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
