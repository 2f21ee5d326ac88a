// Dispatcher cover points

module aq_cov_disp
  import aq_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic [CHANNELS-1:0] i_ch_start,
    input logic                i_ecc_mode
);

  // Mode in which each channel starts a test
  covergroup cg_mode with function sample (int unsigned channel, logic ecc_mode);
    cp_channel: coverpoint channel {bins channel[] = {[0 : CHANNELS - 1]};}
    cp_mode: coverpoint ecc_mode {bins bypass = {0}; bins syndrome_logging = {1};}
    channel_x_mode: cross cp_channel, cp_mode;
  endgroup

  cg_mode mode_cov = new();

  // Sample through arguments, as in the other cover modules
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (i_ch_start[c]) mode_cov.sample(c, i_ecc_mode);
      end
    end
  end

endmodule

bind aq_disp aq_cov_disp u_cov_disp (
    .clk       (clk),
    .rst_n     (rst_n),
    .i_ch_start(o_ch_start),
    .i_ecc_mode(i_cfg.ecc_on)
);
