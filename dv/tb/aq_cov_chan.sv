// Channel cover points

module aq_cov_chan
  import aq_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   i_rd_valid,
    input logic      [DATA_W-1:0] i_rd_data,
    input logic      [ PAR_W-1:0] i_rd_par,
    input logic      [ ECC_K-1:0] i_rd_check,
    input sev_e                   i_rd_sev,
    input logic                   i_rd_cpar,
    input logic                   i_syn_valid,
    input syn_evt_t               i_syn,
    input chan_evt_t              i_evt
);

  // A return in port cycle p is reported in cycle p + 3
  localparam int unsigned REPORT_DELAY = 3;

  logic byte_error;
  logic check_error;
  logic [REPORT_DELAY-1:0] byte_error_r;
  logic [REPORT_DELAY-1:0] check_error_r;

  // Severity of each syndrome event, and the late and parity kinds that carry one
  covergroup cg_syndrome with function sample (
      sev_e severity, logic late, logic byte_parity, logic check_parity
  );
    cp_severity: coverpoint severity {
      bins corrected = {SEV_CORRECTED};
      bins uncorrectable = {SEV_UNCORRECTABLE};
      bins reserved = {SEV_RESERVED};
    }
    cp_late: coverpoint late {bins late = {1};}
    cp_byte_parity: coverpoint byte_parity {bins error = {1};}
    cp_check_parity: coverpoint check_parity {bins error = {1};}
  endgroup

  cg_syndrome syndrome_cov = new();

  // Check both parities of each return at the port
  always_comb begin
    byte_error = 1'b0;
    for (int b = 0; b < PAR_W; b++) begin
      byte_error |= (^i_rd_data[b*8+:8]) != i_rd_par[b];
    end
    check_error = (^{i_rd_check, i_rd_sev}) != i_rd_cpar;
  end

  // Carry them to the report cycle
  always @(posedge clk) begin
    byte_error_r  <= {byte_error_r[REPORT_DELAY-2:0], i_rd_valid && byte_error};
    check_error_r <= {check_error_r[REPORT_DELAY-2:0], i_rd_valid && check_error};
  end

  // Sample through arguments, because Verilator resolves a covergroup's own signal references
  // to one instance of the module and would count that instance for every channel
  always @(posedge clk) begin
    if (rst_n && i_syn_valid) begin
      syndrome_cov.sample(i_syn.severity, i_evt.late, byte_error_r[REPORT_DELAY-1],
                          check_error_r[REPORT_DELAY-1]);
    end
  end

endmodule

bind aq_chan aq_cov_chan u_cov_chan (
    .clk        (clk),
    .rst_n      (rst_n),
    .i_rd_valid (i_rd_valid),
    .i_rd_data  (i_rd_data),
    .i_rd_par   (i_rd_par),
    .i_rd_check (i_rd_check),
    .i_rd_sev   (i_rd_sev),
    .i_rd_cpar  (i_rd_cpar),
    .i_syn_valid(cmp_syn_valid),
    .i_syn      (cmp_syn),
    .i_evt      (cmp_evt)
);
