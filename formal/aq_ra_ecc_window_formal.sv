// Analyzer window hold proof harness

module aq_ra_ecc_window_formal
  import aq_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    i_start,
    input logic                    i_ecc_on,
    input bank_used_t [ BANKS-1:0] i_seed,
    input logic                    i_fail_valid,
    input fail_rec_t               i_fail,
    input logic                    i_finalize,
    input logic                    i_complete,
    input logic       [BANK_W-1:0] i_alloc_bank,
    input rbus_req_t               i_rbus
);

  localparam logic [7:0] RA_ALLOC_BANK = 8'h10;

  `include "formal/aq_ra_formal_instance.svh"

  logic ecc_start;
  logic bank_write;
  logic [BANK_W-1:0] shown_bank_r;
  logic open_r;
  logic holding_r;
  logic [1:0] final_age_r;
  logic settled;
  logic window_ok;
  logic [REG_DW-1:0] window_data;
  logic [7:0] watch_offset_r;
  logic [BANK_W-1:0] watch_bank_r;
  logic watch_ok_r;
  logic [REG_DW-1:0] watch_data_r;
  logic watched;
  logic asked_r;
  bank_verdict_t [BANKS-1:0] verdict_ref_r;
  logic [ANA_LEVEL_W-1:0] level_ref_r;
  logic [BANK_W-1:0] alloc_bank_r;
  logic [BANK_W-1:0] alloc_watch_r;
  logic alloc_ref_valid_r;
  bank_alloc_t alloc_ref_r;
  logic alloc_watched;
  logic fail_taken;

  always_comb begin
    cfg = '0;
    cfg.ecc_on = i_ecc_on;
  end

  assign ecc_start = i_start && i_ecc_on;

  // Follow the bank that software wrote to ALLOC_BANK
  assign bank_write = i_rbus.valid && i_rbus.write && !rbus_rsp.ready &&
      (i_rbus.addr == RA_ALLOC_BANK);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shown_bank_r <= '0;
    end else if (bank_write) begin
      shown_bank_r <= i_rbus.wdata[BANK_W-1:0];
    end
  end

  // Track the test and the cycles since its first finalize
  // holding_r runs from the cycle after an ECC start through the cycle of the
  // next bypass start. A second ECC start keeps it and the sample.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_r <= 1'b0;
      holding_r <= 1'b0;
      final_age_r <= '0;
    end else if (i_start) begin
      open_r <= 1'b1;
      holding_r <= i_ecc_on;
      final_age_r <= '0;
    end else if ((final_age_r != 2'd3) && ((final_age_r != '0) || i_finalize)) begin
      final_age_r <= final_age_r + 1'b1;
    end
  end

  assign settled = !open_r || final_done;

  // Sample the window at the ECC start for the offset then on the bus
  assign window_ok = u_ra.read_ok;
  assign window_data = u_ra.read_data;

  always_ff @(posedge clk) begin
    if (ecc_start && !holding_r) begin
      watch_offset_r <= i_rbus.addr;
      watch_bank_r <= shown_bank_r;
      watch_ok_r <= window_ok;
      watch_data_r <= window_data;
      verdict_ref_r <= verdict;
      level_ref_r <= level;
    end
  end

  // Compare in every cycle the offset is on the bus with the same bank shown
  assign watched = holding_r && (i_rbus.addr == watch_offset_r) && (shown_bank_r == watch_bank_r);

  always_ff @(posedge clk) begin
    asked_r <= rst_n && watched && i_rbus.valid && !i_rbus.write && !rbus_rsp.ready;
  end

  // Sample o_alloc in the first cycle of the hold, for the bank requested at the start
  always_ff @(posedge clk) begin
    alloc_bank_r <= i_alloc_bank;
    if (!rst_n) begin
      alloc_ref_valid_r <= 1'b0;
    end else begin
      alloc_ref_valid_r <= holding_r;
    end
    if (holding_r && !alloc_ref_valid_r) begin
      alloc_ref_r   <= alloc;
      alloc_watch_r <= alloc_bank_r;
    end
  end

  assign alloc_watched = holding_r && alloc_ref_valid_r && (alloc_bank_r == alloc_watch_r);

  assign fail_taken = u_ra.fifo_push || u_ra.analyzed || u_ra.dropped;

`ifdef FORMAL
  `include "formal/aq_ra_formal_assume.svh"

  // Drive the analyzer as its channel does
  // Fails come only inside a test up to its finalize, and an ECC test starts
  // only after reset or the final done of the previous test, because the
  // front end would otherwise still be analyzing.
  m_fail_in_test :
  assume property (@(posedge clk) !i_fail_valid || (open_r && !i_start && (final_age_r == '0)));
  m_ecc_start_settled :
  assume property (@(posedge clk) !ecc_start || settled);

  // Hold the window, the outputs and the done timing until the next bypass start
  a_window_held :
  assert property (@(posedge clk) !checking || !watched ||
                   ((window_ok == watch_ok_r) && (window_data == watch_data_r)));
  a_answer_held :
  assert property (@(posedge clk) !checking || !asked_r ||
                   (rbus_rsp.ready && (rbus_rsp.err == !watch_ok_r) &&
                    (rbus_rsp.rdata == watch_data_r)));
  a_outputs_held :
  assert property (@(posedge clk) !checking || !holding_r ||
                   ((verdict == verdict_ref_r) && (level == level_ref_r)));
  a_alloc_held :
  assert property (@(posedge clk) !checking || !alloc_watched || (alloc == alloc_ref_r));
  a_no_fail_taken :
  assert property (@(posedge clk) !checking || !holding_r || !fail_taken);
  a_done_time :
  assert property (@(posedge clk) !checking || !holding_r || (final_done == (final_age_r == 2'd3)));
`else
  a_window_held :
  assert property (@(posedge clk) disable iff (!rst_n) watched |->
                   ((window_ok == watch_ok_r) && (window_data == watch_data_r)));
  a_answer_held :
  assert property (@(posedge clk) disable iff (!rst_n) asked_r |->
                   (rbus_rsp.ready && (rbus_rsp.err == !watch_ok_r) &&
                    (rbus_rsp.rdata == watch_data_r)));
  a_outputs_held :
  assert property (@(posedge clk) disable iff (!rst_n) holding_r |->
                   ((verdict == verdict_ref_r) && (level == level_ref_r)));
  a_alloc_held :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_watched |-> (alloc == alloc_ref_r));
  a_no_fail_taken :
  assert property (@(posedge clk) disable iff (!rst_n) holding_r |-> !fail_taken);
  a_done_time :
  assert property (@(posedge clk) disable iff (!rst_n) holding_r |->
                   (final_done == (final_age_r == 2'd3)));
`endif

endmodule
