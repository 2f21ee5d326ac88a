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
  logic syn_valid;
  sev_e syn_severity;
  logic syn_busy;
  logic rbus_valid;
  logic rbus_write;
  logic [7:0] rbus_addr;
  int unsigned checked;
  int unsigned counted;
  int unsigned dropped;
  int unsigned syn_checked;
  int unsigned syn_dropped;
  int unsigned spurious_starts;
  logic syn_read;

  aq_log_count_formal u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_start       (start),
      .i_fail_valid  (fail_valid),
      .i_popcount    (popcount),
      .i_evt         (evt),
      .i_syn_valid   (syn_valid),
      .i_syn_severity(syn_severity),
      .i_rbus_valid  (rbus_valid),
      .i_rbus_write  (rbus_write),
      .i_rbus_addr   (rbus_addr)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Pick a bus request: mostly counter reads, some pops of either FIFO and other offsets
  task automatic pick_request();
    int unsigned choice;
    choice = $urandom_range(11);
    rbus_write = 1'b0;
    if (choice < 5) begin
      rbus_addr = CH_FAIL_WORDS_LO + 8'(4 * $urandom_range(17));
    end else if (choice < 7) begin
      rbus_addr = CH_CORRECTED_LO + 8'(4 * $urandom_range(5));
    end else if (choice < 8) begin
      rbus_write = 1'b1;
      rbus_addr  = CH_FIFO_POP;
    end else if (choice < 9) begin
      rbus_write = 1'b1;
      rbus_addr  = CH_SYN_POP;
    end else begin
      rbus_write = 1'($urandom_range(1));
      rbus_addr  = 8'(4 * $urandom_range(0, 44));
      if (!rbus_write && rbus_addr == CH_HIST_DATA) rbus_addr = CH_STATUS;
    end
  endtask

  initial begin
    void'($urandom(32'd41));
    checked = 0;
    counted = 0;
    dropped = 0;
    syn_checked = 0;
    syn_dropped = 0;
    spurious_starts = 0;
    syn_read = 1'b0;
    syn_valid = 1'b0;
    syn_severity = SEV_CORRECTED;
    syn_busy = 1'b0;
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
      popcount = POP_W'($urandom_range(CW_W));
      evt = chan_evt_t'($urandom);

      // Alternate sparse and dense syndrome events, so that the syndrome FIFO drains and fills
      if (cycle % 1000 == 0) syn_busy = ($urandom_range(1) != 0);
      syn_valid = syn_busy ? ($urandom_range(3) != 0) : ($urandom_range(63) == 0);
      syn_severity = sev_e'($urandom_range(3, 1));
      if (!rbus_valid || u_dut.rsp.ready) begin
        rbus_valid = ($urandom_range(2) != 0);
        pick_request();
      end
      syn_read = u_dut.counter_read && u_dut.syn_counter_read;

      // Count the starts that keep a spurious event
      if (rst_n && start && (evt.spurious || u_dut.pending_r[4][0])) spurious_starts++;
      @(negedge clk);
      if (u_dut.expect_r && u_dut.rsp.ready && (u_dut.expected_r != '0)) begin
        checked++;
        if (syn_read) syn_checked++;
      end
      if (u_dut.full) dropped++;
      if (u_dut.syn_full) syn_dropped++;
      if ((cycle + 1) % 10000 == 0) begin
        $display("log_count: %0d cycles, %0d counter reads checked, %0d of them syndrome counts",
                 cycle + 1, checked, syn_checked);
        $display("log_count: %0d cycles with the fail FIFO full, %0d with the syndrome FIFO full",
                 dropped, syn_dropped);
        $display("log_count: %0d starts with a spurious event in the input register or presented",
                 spurious_starts);
      end
    end

    // Require reads of nonzero counts, both FIFOs full and starts that keep a spurious event
    if ((checked < CYCLES / 10) || (syn_checked < CYCLES / 50) || (dropped == 0)
        || (syn_dropped == 0) || (spurious_starts < 3)) begin
      $display("log_count: only %0d reads checked, %0d syndrome counts, %0d and %0d full cycles",
               checked, syn_checked, dropped, syn_dropped);
      $display("log_count: only %0d starts with a spurious event", spurious_starts);
      $display("0 passed, 1 failed");
      $fatal(1);
    end
    $display("1 passed, 0 failed");
    $finish;
  end

endmodule
