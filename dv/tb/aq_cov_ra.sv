// Analyzer cover points

module aq_cov_ra
  import aq_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic [BANK_W-1:0] i_alloc_bank,
    input bank_alloc_t       i_alloc
);

  logic used;

  assign used = (i_alloc.rows != '0) || (i_alloc.cols != '0);

  covergroup cg_alloc @(posedge clk iff (rst_n && used));
    cp_bank: coverpoint i_alloc_bank {bins bank[] = {[0 : BANKS - 1]};}
    cp_spare_rows: coverpoint i_alloc.rows {bins rows[] = {[1 : SPARE_ROWS]};}
    cp_spare_cols: coverpoint i_alloc.cols {bins cols[] = {[1 : SPARE_COLS]};}
  endgroup

  cg_alloc alloc_cov = new();

endmodule

bind aq_ra aq_cov_ra u_cov_ra (
    .clk         (clk),
    .rst_n       (rst_n),
    .i_alloc_bank(i_alloc_bank),
    .i_alloc     (o_alloc)
);
