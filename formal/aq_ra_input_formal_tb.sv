// Analyzer input path harness random run

module aq_ra_input_formal_tb;

  import aq_pkg::*;

  localparam int unsigned SEGMENTS = 40;
  localparam int unsigned SEGMENT_CYCLES = 1500;
  localparam int unsigned DRAIN_LIMIT = 200_000;

  `include "formal/aq_ra_formal_stimulus.svh"

  int unsigned analyzed_total;
  int unsigned dropped_total;
  int unsigned full_cycles;
  int unsigned drained_checks;
  int unsigned window_reads;

  aq_ra_input_formal u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_start     (start),
      .i_seed      (seed),
      .i_fail_valid(fail_valid),
      .i_fail      (fail),
      .i_finalize  (finalize),
      .i_complete  (complete),
      .i_alloc_bank(alloc_bank),
      .i_rbus      (rbus)
  );

  // Tally the outcomes and the full FIFO
  always @(posedge clk) begin
    if (rst_n) begin
      analyzed_total <= analyzed_total + 32'(u_dut.analyzed);
      dropped_total  <= dropped_total + 32'(u_dut.dropped);
      if (u_dut.level == ANA_LEVEL_W'(ANA_FIFO_DEPTH)) full_cycles <= full_cycles + 1;
      if (!start && (u_dut.level == '0) && !u_dut.stage_a) drained_checks <= drained_checks + 1;
    end
  end

  // Read the window now and then, holding each request until it is answered
  always @(negedge clk) begin
    if (!rst_n) begin
      rbus <= '0;
    end else if (rbus.valid) begin
      if (u_dut.rbus_rsp.ready) rbus <= '0;
    end else if ($urandom_range(99) < 5) begin
      rbus.valid <= 1'b1;
      rbus.write <= ($urandom_range(9) == 0);
      rbus.addr <= 8'($urandom_range(6) * 4) | (($urandom_range(1) == 1) ? 8'h50 : 8'h00);
      rbus.wdata <= 32'($urandom_range(BANKS - 1));
      window_reads <= window_reads + 1;
    end
  end

  initial begin
    int unsigned hot_bank;
    int unsigned rate;
    int unsigned waited;
    void'($urandom(32'd23));
    analyzed_total = 0;
    dropped_total = 0;
    full_cycles = 0;
    drained_checks = 0;
    window_reads = 0;
    reset_inputs();

    for (int segment = 0; segment < SEGMENTS; segment++) begin
      start_bypass_test();
      hot_bank = $urandom_range(BANKS - 1);
      rate = (segment % 3 == 0) ? 100 : $urandom_range(30, 95);

      // Present fails while the FIFO has room, in bursts
      for (int cycle = 0; cycle < SEGMENT_CYCLES; cycle++) begin
        if ((segment % 7 == 6) && (cycle == SEGMENT_CYCLES / 2)) begin
          rst_n = 1'b0;
          fail_valid = 1'b0;
          @(negedge clk);
          rst_n = 1'b1;
          start = 1'b1;
          @(negedge clk);
          start = 1'b0;
        end
        present_fail(hot_bank, rate);
      end

      // End the test and let every fail leave the path
      finalize_bypass_test();
      waited = 0;
      while (!u_dut.final_done && waited < DRAIN_LIMIT) begin
        @(negedge clk);
        waited++;
      end
      if (!u_dut.final_done) begin
        $display("ra_input: segment %0d did not finish within %0d cycles", segment, DRAIN_LIMIT);
        $display("0 passed, 1 failed");
        $fatal(1);
      end
      if ((segment + 1) % 10 == 0) begin
        $display("ra_input: %0d segments, %0d analyzed, %0d dropped, FIFO full for %0d cycles",
                 segment + 1, analyzed_total, dropped_total, full_cycles);
      end
    end

    // Require every outcome and a full FIFO to have been seen
    $display("ra_input: %0d drained cycles checked, %0d window accesses", drained_checks,
             window_reads);
    if (analyzed_total < 5000 || dropped_total < 1000 || full_cycles < 100) begin
      $display("ra_input: too little exercised");
      $display("0 passed, 1 failed");
      $fatal(1);
    end
    $display("1 passed, 0 failed");
    $finish;
  end

endmodule
