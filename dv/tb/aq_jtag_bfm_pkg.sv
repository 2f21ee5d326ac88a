// JTAG master model

`timescale 1ps / 1ps

package aq_jtag_bfm_pkg;

  // Remote bitbang socket
  import "DPI-C" function int aq_rbb_open(
    input int port,
    input int seconds
  );
  import "DPI-C" function int aq_rbb_poll();
  import "DPI-C" function void aq_rbb_send(input byte value);
  import "DPI-C" function void aq_rbb_close();

  class aq_jtag_bfm;

    localparam int unsigned MAX_DR = 160;

    virtual aq_jtag_if bus;
    int unsigned tck_half_ps;
    int unsigned ir_len = 5;
    int unsigned scans = 0;
    int unsigned tdo_en_errors = 0;
    int unsigned remote_commands = 0;
    bit verbose = 0;

    // Pin values of the tasks, and of the remote client while it owns the pins
    bit remote = 0;
    logic task_tck = 0;
    logic task_tms = 1;
    logic task_tdi = 0;
    logic task_trst_n = 1;
    logic remote_tck = 0;
    logic remote_tms = 1;
    logic remote_tdi = 0;
    logic remote_trst_n = 1;

    function new(virtual aq_jtag_if bus, int unsigned tck_half_ps = 8333);
      this.bus = bus;
      this.tck_half_ps = tck_half_ps;
    endfunction

    function void drive();
      bus.tck = remote ? remote_tck : task_tck;
      bus.tms = remote ? remote_tms : task_tms;
      bus.tdi = remote ? remote_tdi : task_tdi;
      bus.trst_n = remote ? remote_trst_n : task_trst_n;
    endfunction

    // One TCK period: TMS and TDI change on the falling edge, TDO is taken at the rising edge
    task clock(input logic tms, input logic tdi, output logic tdo);
      task_tms = tms;
      task_tdi = tdi;
      drive();
      #(tck_half_ps);
      task_tck = 1;
      drive();
      tdo = bus.tdo;
      #(tck_half_ps);
      task_tck = 0;
      drive();
    endtask

    task idle(input int unsigned cycles);
      logic unused;
      repeat (cycles) clock(0, 0, unused);
    endtask

    task free_run(input int unsigned cycles, input logic tms);
      logic unused;
      repeat (cycles) clock(tms, 0, unused);
    endtask

    // Reset by TRST, TCK stopped, then settle in Run-Test/Idle
    task reset_trst();
      task_tck = 0;
      task_trst_n = 0;
      drive();
      #(4 * tck_half_ps);
      task_trst_n = 1;
      drive();
      free_run(5, 1);
      idle(4);
    endtask

    // Reset at power-up, as reset_trst with TCK running under TRST_N
    // A two-state simulator acts on an asynchronous reset only at its edge, and a
    // synchronizer output that powers up low gives none. TRST_N therefore falls 1 ps in,
    // and TCK clocks twice while it is low, so every TCK flop is reset as in silicon. The
    // task takes as long as reset_trst.
    task power_up();
      task_tck = 0;
      task_trst_n = 1;
      drive();
      #1;
      task_trst_n = 0;
      drive();
      #(tck_half_ps - 1);
      task_tck = 1;
      drive();
      #(tck_half_ps);
      task_tck = 0;
      drive();
      #(tck_half_ps);
      task_tck = 1;
      drive();
      #(tck_half_ps);
      task_tck = 0;
      task_trst_n = 1;
      drive();
      free_run(5, 1);
      idle(4);
    endtask

    // Reset by five TMS ones
    task reset_tms();
      free_run(5, 1);
      idle(2);
    endtask

    // Assert TRST without any TCK edge and hold it for a time given in TCK periods
    task pulse_trst(input int unsigned periods);
      task_trst_n = 0;
      drive();
      #(2 * tck_half_ps * periods);
      task_trst_n = 1;
      drive();
    endtask

    // Shift from Shift-xR, TMS high on the last bit
    task shift(input logic [MAX_DR-1:0] data_in, input int unsigned length,
               output logic [MAX_DR-1:0] data_out);
      logic tdo;
      data_out = '0;
      for (int i = 0; i < length; i++) begin
        clock(i == length - 1, data_in[i], tdo);
        data_out[i] = tdo;
        if (bus.tdo_en !== 1'b1) tdo_en_errors++;
      end
    endtask

    task ir_scan(input logic [31:0] instruction, output logic [31:0] captured);
      logic [MAX_DR-1:0] data_out;
      logic unused;

      // Run-Test/Idle to Shift-IR
      clock(1, 0, unused);
      clock(1, 0, unused);
      clock(0, 0, unused);
      clock(0, 0, unused);

      shift(MAX_DR'(instruction), ir_len, data_out);
      captured = data_out[31:0];

      // Exit1-IR to Update-IR to Run-Test/Idle
      clock(1, 0, unused);
      clock(0, 0, unused);
      scans++;
      if (verbose) $display("[%0t] jtag ir %0h captured %0h", $time, instruction, captured);
    endtask

    task dr_scan(input logic [MAX_DR-1:0] data_in, input int unsigned length,
                 output logic [MAX_DR-1:0] data_out);
      logic unused;

      // Run-Test/Idle to Shift-DR
      clock(1, 0, unused);
      clock(0, 0, unused);
      clock(0, 0, unused);

      shift(data_in, length, data_out);

      // Exit1-DR to Update-DR to Run-Test/Idle
      clock(1, 0, unused);
      clock(0, 0, unused);
      scans++;
      if (verbose)
        $display("[%0t] jtag dr %0d bits in %0h out %0h", $time, length, data_in, data_out);
    endtask

    // Remote bitbang server, one socket command at a time
    task serve_remote_bitbang(input int port, input int seconds, output int status);
      int command;

      remote = 1;
      remote_tck = 0;
      remote_tms = 1;
      remote_tdi = 0;
      remote_trst_n = 1;
      drive();
      if (aq_rbb_open(port, seconds) != 0) begin
        status = -1;
        remote = 0;
        drive();
        return;
      end
      status = 0;
      forever begin
        command = aq_rbb_poll();
        if (command == -2 || command == "Q") break;
        if (command == -3) begin
          status = -2;
          break;
        end
        if (command < 0) begin
          #(tck_half_ps);
          continue;
        end
        remote_commands++;

        // Pin writes, TDO read and resets
        if (command >= "0" && command <= "7") begin
          remote_tck = command[2];
          remote_tms = command[1];
          remote_tdi = command[0];
          drive();
          #(tck_half_ps);
        end else if (command == "R") begin
          aq_rbb_send(bus.tdo ? "1" : "0");
        end else if (command >= "r" && command <= "u") begin
          remote_trst_n = !(command == "t" || command == "u");
          drive();
          #(tck_half_ps);
        end
      end
      aq_rbb_close();
      remote = 0;
      drive();
    endtask

  endclass

endpackage
