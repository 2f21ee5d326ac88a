// JTAG pins of the testbench

`timescale 1ps / 1ps

interface aq_jtag_if;

  logic tck;
  logic trst_n;
  logic tms;
  logic tdi;
  logic tdo;
  logic tdo_en;

  // Idle master outputs
  initial begin
    tck = 0;
    tms = 1;
    tdi = 0;
    trst_n = 1;
  end

endinterface
