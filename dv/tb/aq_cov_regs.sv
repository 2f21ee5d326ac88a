// Register file cover points

module aq_cov_regs
  import aq_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              i_test_start,
    input logic              i_ecc_mode,
    input logic              i_busy,
    input logic              i_cfg_write,
    input logic [REG_AW-1:0] i_addr,
    input logic [REG_DW-1:0] i_wdata,
    input logic [REG_DW-1:0] i_wmask
);

  localparam int unsigned ECC_MODE_BIT = 2;

  logic mode_write;
  logic written_mode;
  logic tested_r;
  logic last_mode_r;

  // Mode of a test against the mode of the test before it
  covergroup cg_mode_change with function sample (logic [1:0] change);
    cp_between_tests: coverpoint change {
      bins bypass_to_syndrome_logging = {2'b01}; bins syndrome_logging_to_bypass = {2'b10};
    }
  endgroup

  // Mode held against the mode of a MODE write refused while busy
  covergroup cg_mode_refused with function sample (logic [1:0] change);
    cp_while_busy: coverpoint change {
      bins bypass_to_syndrome_logging = {2'b01}; bins syndrome_logging_to_bypass = {2'b10};
    }
  endgroup

  cg_mode_change  change_cov = new();
  cg_mode_refused refused_cov = new();

  // Take the ECC_MODE of a MODE write, byte strobes applied
  assign mode_write   = i_cfg_write && (i_addr[7:0] == REG_MODE[7:0]);
  assign written_mode = i_wmask[ECC_MODE_BIT] ? i_wdata[ECC_MODE_BIT] : i_ecc_mode;

  // Keep the mode of the last test since reset
  always @(posedge clk) begin
    if (!rst_n) begin
      tested_r <= 1'b0;
    end else if (i_test_start) begin
      tested_r <= 1'b1;
      last_mode_r <= i_ecc_mode;
    end
  end

  // Sample through arguments, as in the other cover modules
  always @(posedge clk) begin
    if (rst_n) begin
      if (i_test_start && tested_r) change_cov.sample({last_mode_r, i_ecc_mode});
      if (mode_write && i_busy) refused_cov.sample({i_ecc_mode, written_mode});
    end
  end

endmodule

bind aq_regs aq_cov_regs u_cov_regs (
    .clk         (clk),
    .rst_n       (rst_n),
    .i_test_start(test_start_r),
    .i_ecc_mode  (cfg_r.ecc_on),
    .i_busy      (busy),
    .i_cfg_write (exec && op_write && is_cfg),
    .i_addr      (op_addr),
    .i_wdata     (op_wdata),
    .i_wmask     (wmask)
);
