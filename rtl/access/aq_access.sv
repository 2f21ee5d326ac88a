// Test access unit

module aq_access
  import aq_pkg::*;
#(
    parameter logic [31:0] IDCODE = IDCODE_DEFAULT
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     i_tck,
    input  logic                     i_trst_n,
    input  logic                     i_tms,
    input  logic                     i_tdi,
    output logic                     o_tdo,
    output logic                     o_tdo_en,
    input  logic                     i_psel,
    input  logic                     i_penable,
    input  logic                     i_pwrite,
    input  logic      [  REG_AW-1:0] i_paddr,
    input  logic      [  REG_DW-1:0] i_pwdata,
    input  logic      [         3:0] i_pstrb,
    input  logic      [         2:0] i_pprot,
    output logic                     o_pready,
    output logic      [  REG_DW-1:0] o_prdata,
    output logic                     o_pslverr,
    output cfg_t                     o_cfg,
    output logic                     o_start,
    output logic                     o_test_start,
    output logic                     o_abort,
    output logic      [CHANNELS-1:0] o_chan_abort,
    output logic                     o_rep_soft,
    output logic                     o_rep_fuse,
    output logic                     o_irq,
    output logic                     o_busy,
    output logic                     o_prog_req,
    output logic                     o_prog_write,
    output logic      [    PC_W-1:0] o_prog_addr,
    output logic      [  INSN_W-1:0] o_prog_wdata,
    input  logic                     i_prog_gnt,
    input  logic                     i_prog_rvalid,
    input  logic      [  INSN_W-1:0] i_prog_rdata,
    input  logic                     i_chk_done,
    input  chk_err_e                 i_chk_err,
    input  logic      [    PC_W-1:0] i_chk_err_pc,
    input  logic      [ BOUND_W-1:0] i_bound,
    input  logic                     i_disp_done,
    input  logic      [   CNT_W-1:0] i_gfail,
    input  ch_state_e [CHANNELS-1:0] i_ch_state,
    input  logic                     i_rep_done,
    input  rep_err_e                 i_rep_err,
    input  logic                     i_rep_loading,
    output rbus_req_t                o_rep_rbus,
    input  rbus_rsp_t                i_rep_rbus,
    output rbus_req_t [CHANNELS-1:0] o_ch_rbus,
    input  rbus_rsp_t [CHANNELS-1:0] i_ch_rbus,
    output rbus_req_t [CHANNELS-1:0] o_ana_rbus,
    input  rbus_rsp_t [CHANNELS-1:0] i_ana_rbus
);

  logic              tap_req;
  logic              tap_req_write;
  logic [REG_AW-1:0] tap_req_addr;
  logic [REG_DW-1:0] tap_req_wdata;
  logic              tap_ack;
  logic [       1:0] tap_rsp_status;
  logic [REG_DW-1:0] tap_rsp_rdata;
  logic              tap_clk_ready;
  logic [       2:0] tap_flags;
  logic [       2:0] engine_flags;
  logic              test_done;

  logic              apb_valid;
  logic              apb_write;
  logic [REG_AW-1:0] apb_addr;
  logic [REG_DW-1:0] apb_wdata;
  logic [       3:0] apb_strb;
  logic              apb_done;
  logic              apb_err;
  logic [REG_DW-1:0] apb_rdata;

  logic              cdc_valid;
  logic              cdc_write;
  logic [REG_AW-1:0] cdc_addr;
  logic [REG_DW-1:0] cdc_wdata;
  logic              cdc_done;
  logic              cdc_err;
  logic [REG_DW-1:0] cdc_rdata;

  assign engine_flags = {test_done, o_irq, o_busy};

  aq_tap #(
      .IDCODE(IDCODE)
  ) u_tap (
      .i_tck       (i_tck),
      .i_trst_n    (i_trst_n),
      .i_tms       (i_tms),
      .i_tdi       (i_tdi),
      .o_tdo       (o_tdo),
      .o_tdo_en    (o_tdo_en),
      .o_req       (tap_req),
      .o_req_write (tap_req_write),
      .o_req_addr  (tap_req_addr),
      .o_req_wdata (tap_req_wdata),
      .i_ack       (tap_ack),
      .i_rsp_status(tap_rsp_status),
      .i_rsp_rdata (tap_rsp_rdata),
      .i_clk_ready (tap_clk_ready),
      .i_flags     (tap_flags)
  );

  aq_tap_cdc u_tap_cdc (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_req       (tap_req),
      .i_req_write (tap_req_write),
      .i_req_addr  (tap_req_addr),
      .i_req_wdata (tap_req_wdata),
      .o_ack       (tap_ack),
      .o_rsp_status(tap_rsp_status),
      .o_rsp_rdata (tap_rsp_rdata),
      .o_clk_ready (tap_clk_ready),
      .i_flags     (engine_flags),
      .o_flags     (tap_flags),
      .o_valid     (cdc_valid),
      .o_write     (cdc_write),
      .o_addr      (cdc_addr),
      .o_wdata     (cdc_wdata),
      .i_done      (cdc_done),
      .i_err       (cdc_err),
      .i_rdata     (cdc_rdata)
  );

  aq_apb u_apb (
      .clk      (clk),
      .rst_n    (rst_n),
      .i_psel   (i_psel),
      .i_penable(i_penable),
      .i_pwrite (i_pwrite),
      .i_paddr  (i_paddr),
      .i_pwdata (i_pwdata),
      .i_pstrb  (i_pstrb),
      .i_pprot  (i_pprot),
      .o_pready (o_pready),
      .o_prdata (o_prdata),
      .o_pslverr(o_pslverr),
      .o_valid  (apb_valid),
      .o_write  (apb_write),
      .o_addr   (apb_addr),
      .o_wdata  (apb_wdata),
      .o_strb   (apb_strb),
      .i_done   (apb_done),
      .i_err    (apb_err),
      .i_rdata  (apb_rdata)
  );

  aq_regs u_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_apb_valid  (apb_valid),
      .i_apb_write  (apb_write),
      .i_apb_addr   (apb_addr),
      .i_apb_wdata  (apb_wdata),
      .i_apb_strb   (apb_strb),
      .o_apb_done   (apb_done),
      .o_apb_err    (apb_err),
      .o_apb_rdata  (apb_rdata),
      .i_tap_valid  (cdc_valid),
      .i_tap_write  (cdc_write),
      .i_tap_addr   (cdc_addr),
      .i_tap_wdata  (cdc_wdata),
      .o_tap_done   (cdc_done),
      .o_tap_err    (cdc_err),
      .o_tap_rdata  (cdc_rdata),
      .o_cfg        (o_cfg),
      .o_start      (o_start),
      .o_test_start (o_test_start),
      .o_abort      (o_abort),
      .o_chan_abort (o_chan_abort),
      .o_rep_soft   (o_rep_soft),
      .o_rep_fuse   (o_rep_fuse),
      .o_irq        (o_irq),
      .o_busy       (o_busy),
      .o_test_done  (test_done),
      .o_prog_req   (o_prog_req),
      .o_prog_write (o_prog_write),
      .o_prog_addr  (o_prog_addr),
      .o_prog_wdata (o_prog_wdata),
      .i_prog_gnt   (i_prog_gnt),
      .i_prog_rvalid(i_prog_rvalid),
      .i_prog_rdata (i_prog_rdata),
      .i_chk_done   (i_chk_done),
      .i_chk_err    (i_chk_err),
      .i_chk_err_pc (i_chk_err_pc),
      .i_bound      (i_bound),
      .i_disp_done  (i_disp_done),
      .i_gfail      (i_gfail),
      .i_ch_state   (i_ch_state),
      .i_rep_done   (i_rep_done),
      .i_rep_err    (i_rep_err),
      .i_rep_loading(i_rep_loading),
      .o_rep_rbus   (o_rep_rbus),
      .i_rep_rbus   (i_rep_rbus),
      .o_ch_rbus    (o_ch_rbus),
      .i_ch_rbus    (i_ch_rbus),
      .o_ana_rbus   (o_ana_rbus),
      .i_ana_rbus   (i_ana_rbus)
  );

endmodule
