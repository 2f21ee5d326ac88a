// Logger counter random run

module aq_log_count_formal_tb;

  import aq_pkg::*;

  localparam int unsigned CYCLES = 40000;

  logic clk;
  logic rst_n;
  logic start;
  logic fail_valid;
  logic [POP_W-1:0] popcount;
  chan_evt_t evt;
  logic rbus_valid;
  logic rbus_write;
  logic [7:0] rbus_addr;
  int unsigned checked;
  int unsigned counted;
  int unsigned dropped;

  aq_log_count_formal u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_start     (start),
      .i_fail_valid(fail_valid),
      .i_popcount  (popcount),
      .i_evt       (evt),
      .i_rbus_valid(rbus_valid),
      .i_rbus_write(rbus_write),
      .i_rbus_addr (rbus_addr)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Pick a bus request: mostly counter reads, some FIFO pops and other offsets
  task automatic pick_request();
    int unsigned choice;
    choice = $urandom_range(9);
    rbus_write = 1'b0;
    if (choice < 6) begin
      rbus_addr = CH_FAIL_WORDS_LO + 8'(4 * $urandom_range(17));
    end else if (choice < 8) begin
      rbus_write = 1'b1;
      rbus_addr  = CH_FIFO_POP;
    end else begin
      rbus_write = 1'($urandom_range(1));
      rbus_addr  = 8'(4 * $urandom_range(0, 30));
      if (!rbus_write && rbus_addr == CH_HIST_DATA) rbus_addr = CH_STATUS;
    end
  endtask

  initial begin
    void'($urandom(32'd41));
    checked = 0;
    counted = 0;
    dropped = 0;
    rst_n = 1'b0;
    start = 1'b0;
    fail_valid = 1'b0;
    popcount = '0;
    evt = '0;
    rbus_valid = 1'b0;
    rbus_write = 1'b0;
    rbus_addr = '0;
    repeat (3) @(negedge clk);

    // Drive bursts of fails and events with rare starts and resets
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      rst_n = ($urandom_range(9999) != 0);
      start = ($urandom_range(2999) == 0);
      fail_valid = ($urandom_range(3) != 0);
      popcount = POP_W'($urandom_range(DATA_W));
      evt = chan_evt_t'($urandom);
      if (!rbus_valid || u_dut.rsp.ready) begin
        rbus_valid = ($urandom_range(2) != 0);
        pick_request();
      end
      @(negedge clk);
      if (u_dut.expect_r && u_dut.rsp.ready && (u_dut.expected_r != '0)) begin
        checked++;
      end
      if (u_dut.full) dropped++;
      if ((cycle + 1) % 10000 == 0) begin
        $display("log_count: %0d cycles, %0d counter reads checked, %0d cycles with the FIFO full",
                 cycle + 1, checked, dropped);
      end
    end

    // Require reads of nonzero counts and a full FIFO
    if (checked < CYCLES / 10 || dropped == 0) begin
      $display("log_count: only %0d reads checked, %0d full cycles", checked, dropped);
      $display("0 passed, 1 failed");
      $fatal(1);
    end
    $display("1 passed, 0 failed");
    $finish;
  end

endmodule
