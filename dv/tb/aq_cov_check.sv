// Program checker cover points

module aq_cov_check
  import aq_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     i_done,
    input chk_err_e i_err
);

  covergroup cg_check with function sample (chk_err_e err);
    cp_err: coverpoint err {
      bins ok = {CHK_OK};
      bins illegal_opcode = {CHK_ILLEGAL_OPCODE};
      bins loop_unbalanced = {CHK_LOOP_UNBALANCED};
      bins loop_depth = {CHK_LOOP_DEPTH};
      bins count_range = {CHK_COUNT_RANGE};
      bins bound_overflow = {CHK_BOUND_OVERFLOW};
      bins addr_range = {CHK_ADDR_RANGE};
      bins geometry = {CHK_GEOMETRY};
      bins scramble = {CHK_SCRAMBLE};
      bins branch_target = {CHK_BRANCH_TARGET};
      bins pair_link = {CHK_PAIR_LINK};
      bins no_end = {CHK_NO_END};
      bins elem_format = {CHK_ELEM_FORMAT};
      bins pattern = {CHK_PATTERN};
      bins empty_sweep = {CHK_EMPTY_SWEEP};
      bins refresh = {CHK_REFRESH};
      bins region = {CHK_REGION};
    }
  endgroup

  cg_check check_cov = new();

  // Sample through arguments, as in every cover module, because Verilator resolves a
  // covergroup's own signal references to one instance of the module
  always @(posedge clk) begin
    if (rst_n && i_done) check_cov.sample(i_err);
  end

endmodule

bind aq_prog_check aq_cov_check u_cov_check (
    .clk   (clk),
    .rst_n (rst_n),
    .i_done(o_done),
    .i_err (o_err)
);
