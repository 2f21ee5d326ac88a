// Miscompare mask and popcount pipeline

module aq_cmp_diff
  import aq_pkg::*;
(
    input  logic              clk,
    input  logic              i_load,
    input  logic              i_ecc_on,
    input  logic [DATA_W-1:0] i_data,
    input  logic [ ECC_K-1:0] i_check,
    input  sev_e              i_severity,
    input  logic [  CW_W-1:0] i_expected,
    input  logic [ PAR_W-1:0] i_par,
    input  logic              i_cpar,
    output logic [  CW_W-1:0] o_mask,
    output logic              o_fail,
    output logic              o_parity_err,
    output logic [ POP_W-1:0] o_popcount,
    output logic [ ECC_K-1:0] o_check,
    output sev_e              o_severity
);

  // The codeword is counted in as many groups as the data has bytes, so the
  // second stage adds no more terms than it did for the data word alone.
  localparam int unsigned GROUPS = PAR_W;
  localparam int unsigned GROUP_W = (CW_W + GROUPS - 1) / GROUPS;
  localparam int unsigned GROUP_POP_W = $clog2(GROUP_W + 1);
  localparam int unsigned PAD_W = GROUPS * GROUP_W;

  logic [CW_W-1:0] keep;
  logic [CW_W-1:0] mask;
  logic [PAD_W-1:0] mask_pad;
  logic [GROUPS-1:0][GROUP_POP_W-1:0] group_pop;
  logic data_par_err;
  logic check_par_err;
  logic [CW_W-1:0] mask_r;
  logic fail_r;
  logic parity_err_r;
  logic [GROUPS-1:0][GROUP_POP_W-1:0] group_pop_r;
  logic [ECC_K-1:0] check_r;
  sev_e severity_r;

  // Leave the check bits out with ECC on
  assign keep = {{ECC_K{!i_ecc_on}}, {DATA_W{1'b1}}};
  assign mask = ({i_check, i_data} ^ i_expected) & keep;
  assign mask_pad = PAD_W'(mask);

  // Count each group of the mask
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_pop[g] = '0;
      for (int i = 0; i < GROUP_W; i++) begin
        group_pop[g] = group_pop[g] + GROUP_POP_W'(mask_pad[g*GROUP_W+i]);
      end
    end
  end

  // Parity of the data bytes and of the check field with the severity
  assign data_par_err  = (byte_parity(i_data) != i_par);
  assign check_par_err = (check_parity(i_check, i_severity) != i_cpar);

  // First stage
  always_ff @(posedge clk) begin
    if (i_load) begin
      mask_r <= mask;
      fail_r <= |mask;
      parity_err_r <= data_par_err || check_par_err;
      group_pop_r <= group_pop;
      check_r <= i_check;
      severity_r <= i_severity;
    end
  end

  // Sum the group counts in the second stage
  always_comb begin
    o_popcount = '0;
    for (int g = 0; g < GROUPS; g++) begin
      o_popcount = o_popcount + POP_W'(group_pop_r[g]);
    end
  end

  assign o_mask = mask_r;
  assign o_fail = fail_r;
  assign o_parity_err = parity_err_r;
  assign o_check = check_r;
  assign o_severity = severity_r;

endmodule
