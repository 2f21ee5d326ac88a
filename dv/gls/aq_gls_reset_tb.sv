// Netlist reset test

`timescale 1ps / 1ps

module aq_gls_reset_tb;

  import aq_pkg::*;

  localparam int CLK_PERIOD = 2084;
  localparam int TCK_PERIOD = 16668;
  localparam int RESET_CYCLES = 16;
  localparam int IDLE_FROM = 4;
  localparam int CHECK_CYCLES = 5000;

  logic clk;
  logic rst_n;
  logic tck;
  logic trst_n;

  // Inputs held idle
  logic tms, tdi;
  logic psel, penable, pwrite;
  logic [REG_AW-1:0] paddr;
  logic [REG_DW-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [CHANNELS-1:0] row_ready, col_ready, rd_valid, rep_sdi;
  logic [CHANNELS-1:0][DATA_W-1:0] rd_data;
  logic [CHANNELS-1:0][PAR_W-1:0] rd_par;
  logic [CHANNELS-1:0][TAG_W-1:0] rd_tag;
  logic fuse_ack;
  logic [FUSE_DW-1:0] fuse_rdata;

  // Outputs
  wire tdo, tdo_en, pready, pslverr;
  wire [REG_DW-1:0] prdata;
  wire [CHANNELS-1:0] row_valid, col_valid, col_write, col_pair;
  wire [CHANNELS-1:0][1:0] row_cmd;
  wire [CHANNELS-1:0][BANK_W-1:0] row_bank, col_bank;
  wire [CHANNELS-1:0][ ROW_W-1:0] row_addr;
  wire [CHANNELS-1:0][ COL_W-1:0] col_addr;
  wire [CHANNELS-1:0][DATA_W-1:0] col_wdata;
  wire [CHANNELS-1:0][ TAG_W-1:0] col_tag;
  wire rep_shift, rep_update, fuse_req, fuse_write, irq, busy;
  wire [CHANNELS-1:0] rep_sdo;
  wire [ FUSE_AW-1:0] fuse_addr;
  wire [ FUSE_DW-1:0] fuse_wdata;

  aq_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .i_tck(tck),
      .i_trst_n(trst_n),
      .i_tms(tms),
      .i_tdi(tdi),
      .o_tdo(tdo),
      .o_tdo_en(tdo_en),
      .i_psel(psel),
      .i_penable(penable),
      .i_pwrite(pwrite),
      .i_paddr(paddr),
      .i_pwdata(pwdata),
      .i_pstrb(pstrb),
      .i_pprot(pprot),
      .o_pready(pready),
      .o_prdata(prdata),
      .o_pslverr(pslverr),
      .o_row_valid(row_valid),
      .i_row_ready(row_ready),
      .o_row_cmd(row_cmd),
      .o_row_bank(row_bank),
      .o_row_addr(row_addr),
      .o_col_valid(col_valid),
      .i_col_ready(col_ready),
      .o_col_write(col_write),
      .o_col_bank(col_bank),
      .o_col_addr(col_addr),
      .o_col_wdata(col_wdata),
      .o_col_tag(col_tag),
      .o_col_pair(col_pair),
      .i_rd_valid(rd_valid),
      .i_rd_data(rd_data),
      .i_rd_par(rd_par),
      .i_rd_tag(rd_tag),
      .o_rep_shift(rep_shift),
      .o_rep_update(rep_update),
      .o_rep_sdo(rep_sdo),
      .i_rep_sdi(rep_sdi),
      .o_fuse_req(fuse_req),
      .i_fuse_ack(fuse_ack),
      .o_fuse_write(fuse_write),
      .o_fuse_addr(fuse_addr),
      .o_fuse_wdata(fuse_wdata),
      .i_fuse_rdata(fuse_rdata),
      .o_irq(irq),
      .o_busy(busy)
  );

  // Control outputs under check
  localparam int CONTROLS = 10;
  function automatic string control_name(int index);
    case (index)
      0: return "o_row_valid";
      1: return "o_col_valid";
      2: return "o_fuse_req";
      3: return "o_rep_shift";
      4: return "o_rep_update";
      5: return "o_irq";
      6: return "o_busy";
      7: return "o_tdo_en";
      8: return "o_pready";
      default: return "o_pslverr";
    endcase
  endfunction

  function automatic bit control_unknown(int index);
    case (index)
      0: return $isunknown(row_valid);
      1: return $isunknown(col_valid);
      2: return $isunknown(fuse_req);
      3: return $isunknown(rep_shift);
      4: return $isunknown(rep_update);
      5: return $isunknown(irq);
      6: return $isunknown(busy);
      7: return $isunknown(tdo_en);
      8: return $isunknown(pready);
      default: return $isunknown(pslverr);
    endcase
  endfunction

  // Fuse macro answering every request with a blank word
  int fuse_requests = 0;
  int chain_shifts = 0;
  always @(posedge clk) begin
    fuse_ack <= fuse_req;
    if (fuse_req === 1'b1 && fuse_ack === 1'b0) fuse_requests++;
    if (rep_shift === 1'b1) chain_shifts++;
  end
  assign fuse_rdata = '0;

  // Clocks
  initial begin
    clk = 0;
    forever #(CLK_PERIOD / 2) clk = !clk;
  end

  initial begin
    tck = 0;
    forever #(TCK_PERIOD / 2) tck = !tck;
  end

  int errors = 0;
  int checks = 0;
  int bad_count  [CONTROLS];

  // Sample every control output on the falling clock edge
  task automatic check_controls(string phase, int cycle);
    for (int i = 0; i < CONTROLS; i++) begin
      checks++;
      if (control_unknown(i)) begin
        if (bad_count[i] == 0) begin
          $display("ERROR %s cycle %0d: %s is unknown", phase, cycle, control_name(i));
        end
        bad_count[i]++;
        errors++;
      end
    end
  endtask

  int x_at_start;

  initial begin
    // Drive the inputs to idle values
    rst_n = 0;
    trst_n = 0;
    tms = 1;
    tdi = 0;
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    row_ready = '1;
    col_ready = '1;
    rd_valid = '0;
    rd_data = '0;
    rd_par = '0;
    rd_tag = '0;
    rep_sdi = '0;
    for (int i = 0; i < CONTROLS; i++) begin
      bad_count[i] = 0;
    end

    // Confirm that the netlist starts from X
    // A flop model or macro that comes up known would let the test pass
    // without exercising the reset, so the test needs at least one unknown
    // control output before the first clock edge.
    #(CLK_PERIOD / 4);
    x_at_start = 0;
    for (int i = 0; i < CONTROLS; i++) x_at_start += control_unknown(i);
    $display("gls: %0d of %0d control outputs unknown before the first clock", x_at_start,
             CONTROLS);
    if (x_at_start == 0) begin
      $display(
          "ERROR no control output is unknown at the start, so the netlist did not start from X");
      errors++;
    end

    // Hold both resets
    $display("gls: holding rst_n and i_trst_n low for %0d clk cycles", RESET_CYCLES);
    for (int cycle = 1; cycle <= RESET_CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle > IDLE_FROM) check_controls("in reset", cycle);
    end

    // Release the resets
    @(posedge tck);
    #1;
    trst_n = 1;
    @(posedge clk);
    #1;
    rst_n = 1;
    $display("gls: released the resets at %0t ps, checking %0d cycles", $time, CHECK_CYCLES);

    // Check after the release
    for (int cycle = 1; cycle <= CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      check_controls("after reset", cycle);
      if (cycle % 500 == 0)
        $display(
            "gls: %0d cycles after reset, %0d fuse requests, %0d errors",
            cycle,
            fuse_requests,
            errors
        );
    end

    // Summarize
    for (int i = 0; i < CONTROLS; i++) begin
      if (bad_count[i] > 0)
        $display("gls: %s unknown in %0d samples", control_name(i), bad_count[i]);
    end
    $display("gls: %0d fuse requests and %0d chain shifts after reset", fuse_requests,
             chain_shifts);
    $display("gls: %0d samples checked, %0d unknown", checks, errors);

    // Require the fuse load
    // The repair interface reads the fuses back after every reset, once its
    // quiet time of 1,024 cycles has passed. Without a request the fuse and
    // chain outputs were only checked while idle.
    if (fuse_requests == 0) begin
      $display("ERROR no fuse request within %0d cycles after reset", CHECK_CYCLES);
      errors++;
    end
    if (checks != CONTROLS * (RESET_CYCLES - IDLE_FROM + CHECK_CYCLES)) begin
      $display("ERROR expected %0d samples", CONTROLS * (RESET_CYCLES - IDLE_FROM + CHECK_CYCLES));
      errors++;
    end
    if (errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    $finish;
  end

endmodule
