// Analyzer cover points

module aq_cov_ra
  import aq_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic        [BANK_W-1:0] i_alloc_bank,
    input bank_alloc_t              i_alloc
);

  logic used;

  assign used = (i_alloc.rows != '0) || (i_alloc.cols != '0);

  covergroup cg_alloc with function sample (logic [BANK_W-1:0] bank, bank_alloc_t alloc);
    cp_bank: coverpoint bank {bins bank[] = {[0 : BANKS - 1]};}
    cp_spare_rows: coverpoint alloc.rows {bins rows[] = {[1 : SPARE_ROWS]};}
    cp_spare_cols: coverpoint alloc.cols {bins cols[] = {[1 : SPARE_COLS]};}
  endgroup

  cg_alloc alloc_cov = new();

  // Sample through arguments, because Verilator resolves a covergroup's own signal references
  // to one instance of the module and would count that instance for every channel
  always @(posedge clk) begin
    if (rst_n && used) alloc_cov.sample(i_alloc_bank, i_alloc);
  end

endmodule

bind aq_ra aq_cov_ra u_cov_ra (
    .clk         (clk),
    .rst_n       (rst_n),
    .i_alloc_bank(i_alloc_bank),
    .i_alloc     (o_alloc)
);
