// APB4 master model

`timescale 1ps / 1ps

package aq_apb_bfm_pkg;

  class aq_apb_bfm;

    virtual aq_apb_if bus;
    int unsigned timeout_cycles = 2000;
    int unsigned idle_max = 0;
    int unsigned seed = 32'h1234_5678;
    int unsigned transfers = 0;
    int unsigned timeouts = 0;
    int unsigned wait_states = 0;
    bit verbose = 0;

    function new(virtual aq_apb_if bus);
      this.bus = bus;
    endfunction

    function int unsigned next_random();
      seed = seed ^ (seed << 13);
      seed = seed ^ (seed >> 17);
      seed = seed ^ (seed << 5);
      return seed;
    endfunction

    // One transfer, setup then access until PREADY. Outputs change and PREADY is looked at on
    // the falling edge, so the slave samples stable values whatever the scheduling of the
    // rising edge.
    task transfer(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                  input logic [3:0] strb, output logic [31:0] rdata, output bit slverr,
                  output bit timed_out);
      int unsigned waited;

      @(negedge bus.clk);
      if (idle_max != 0) repeat (next_random() % (idle_max + 1)) @(negedge bus.clk);
      bus.psel = 1;
      bus.penable = 0;
      bus.pwrite = write;
      bus.paddr = addr;
      bus.pwdata = write ? wdata : 32'h0;
      bus.pstrb = write ? strb : 4'h0;
      bus.pprot = 3'(next_random());
      @(negedge bus.clk);
      bus.penable = 1;
      waited = 0;
      timed_out = 0;
      while (!bus.pready) begin
        @(negedge bus.clk);
        waited++;
        if (waited >= timeout_cycles) begin
          timed_out = 1;
          timeouts++;
          break;
        end
      end
      wait_states += waited;
      rdata  = bus.prdata;
      slverr = bus.pslverr;
      @(negedge bus.clk);
      bus.psel = 0;
      bus.penable = 0;
      bus.pwrite = 0;
      transfers++;
      if (verbose)
        $display(
            "[%0t] apb %s %04h %08h err=%0d waits=%0d",
            $time,
            write ? "wr" : "rd",
            addr,
            write ? wdata : rdata,
            slverr,
            waited
        );
    endtask

    task write(input logic [15:0] addr, input logic [31:0] wdata, output bit slverr);
      logic [31:0] unused;
      bit timed_out;
      transfer(1, addr, wdata, 4'hF, unused, slverr, timed_out);
      if (timed_out) slverr = 1;
    endtask

    task write_strb(input logic [15:0] addr, input logic [31:0] wdata, input logic [3:0] strb,
                    output bit slverr);
      logic [31:0] unused;
      bit timed_out;
      transfer(1, addr, wdata, strb, unused, slverr, timed_out);
      if (timed_out) slverr = 1;
    endtask

    task read(input logic [15:0] addr, output logic [31:0] rdata, output bit slverr);
      bit timed_out;
      transfer(0, addr, 32'h0, 4'h0, rdata, slverr, timed_out);
      if (timed_out) slverr = 1;
    endtask

    // Check that a transfer completes with PSLVERR as expected
    task write_check(input logic [15:0] addr, input logic [31:0] wdata, input bit expect_err,
                     inout int errors);
      bit slverr;
      write(addr, wdata, slverr);
      if (slverr != expect_err) begin
        $display("ERROR apb write %04h: pslverr %0d, expected %0d", addr, slverr, expect_err);
        errors++;
      end
    endtask

    task read_check(input logic [15:0] addr, input logic [31:0] expected, input logic [31:0] mask,
                    inout int errors);
      logic [31:0] rdata;
      bit slverr;
      read(addr, rdata, slverr);
      if (slverr || ((rdata & mask) !== (expected & mask))) begin
        $display("ERROR apb read %04h: %08h err=%0d, expected %08h mask %08h", addr, rdata, slverr,
                 expected, mask);
        errors++;
      end
    endtask

    // Count cycles until PREADY answers an idle read, for the reset tests
    task read_timed(input logic [15:0] addr, output logic [31:0] rdata, output bit slverr,
                    output int unsigned cycles);
      bit timed_out;
      int unsigned waits_before;
      waits_before = wait_states;
      transfer(0, addr, 32'h0, 4'h0, rdata, slverr, timed_out);
      cycles = wait_states - waits_before;
      if (timed_out) slverr = 1;
    endtask

  endclass

endpackage
