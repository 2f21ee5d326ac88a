// Analyzer window hold harness random run

module aq_ra_ecc_window_formal_tb;

  import aq_pkg::*;

  localparam int unsigned SEGMENTS = 60;
  localparam int unsigned BYPASS_CYCLES = 400;
  localparam int unsigned DRAIN_LIMIT = 200_000;

  `include "formal/aq_ra_formal_stimulus.svh"

  logic ecc_on;
  int unsigned watched_cycles;
  int unsigned answers;
  int unsigned ecc_tests;
  int unsigned counts_held;
  int unsigned spares_held;
  int unsigned bank_writes;
  logic aim_valid;
  logic [7:0] aim_offset;

  aq_ra_ecc_window_formal u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_start     (start),
      .i_ecc_on    (ecc_on),
      .i_seed      (seed),
      .i_fail_valid(fail_valid),
      .i_fail      (fail),
      .i_finalize  (finalize),
      .i_complete  (complete),
      .i_alloc_bank(alloc_bank),
      .i_rbus      (rbus)
  );

  // Pick a window offset, mostly a defined one
  localparam int unsigned OFFSETS = 23;

  function automatic logic [7:0] defined_offset(input int unsigned index);
    if (index < 6) return 8'(4 * index);
    if (index < 18) return 8'h20 + 8'(4 * (index - 6));
    return 8'h50 + 8'(4 * (index - 18));
  endfunction

  function automatic logic [7:0] draw_offset();
    if ($urandom_range(7) == 0) return 8'($urandom);
    return defined_offset($urandom_range(OFFSETS - 1));
  endfunction

  // Tally the compared cycles and answers
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.watched) begin
        watched_cycles <= watched_cycles + 1;
        if (u_dut.watch_offset_r inside {8'h50, 8'h54} && (u_dut.watch_data_r != '0)) begin
          counts_held <= counts_held + 1;
        end
        if ((u_dut.watch_offset_r == 8'h14) && (u_dut.watch_data_r != '0)) begin
          spares_held <= spares_held + 1;
        end
      end
      if (u_dut.asked_r) answers <= answers + 1;
      if (u_dut.holding_r && u_dut.bank_write) bank_writes <= bank_writes + 1;
    end
  end

  // Access the window, favoring the compared offset and bank
  function automatic logic [7:0] next_offset();
    if (aim_valid) return aim_offset;
    if (u_dut.holding_r && ($urandom_range(1) == 0)) return u_dut.watch_offset_r;
    return draw_offset();
  endfunction

  function automatic logic [BANK_W-1:0] next_bank();
    if ($urandom_range(1) == 0) return u_dut.watch_bank_r;
    return BANK_W'($urandom_range(BANKS - 1));
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      rbus <= '0;
    end else if (rbus.valid) begin
      if (u_dut.rbus_rsp.ready) begin
        rbus.valid <= 1'b0;
        rbus.addr  <= next_offset();
      end
    end else if ($urandom_range(99) < 30) begin
      rbus.valid <= 1'b1;
      rbus.write <= ($urandom_range(9) == 0);
      rbus.addr  <= ($urandom_range(3) == 0) ? 8'h10 : next_offset();
      rbus.wdata <= 32'(next_bank());
    end else begin
      rbus.addr <= next_offset();
    end
  end

  task automatic fail_out(input string reason);
    $display("ra_ecc_window: %s", reason);
    $display("0 passed, 1 failed");
    $fatal(1);
  endtask

  // Wait for final done of the running test
  task automatic wait_done(input int unsigned limit);
    int unsigned waited = 0;
    while (!u_dut.final_done && waited < limit) begin
      alloc_bank = BANK_W'($urandom_range(BANKS - 1));
      @(negedge clk);
      waited++;
    end
    if (!u_dut.final_done) fail_out("a test did not finish");
  endtask

  // Run a syndrome-logging test with fails that must be ignored
  task automatic ecc_test();
    int unsigned cycles;

    // Step the offset on the bus at the start through the defined ones
    aim_offset = (ecc_tests % 4 == 3) ? 8'($urandom) : defined_offset(ecc_tests % OFFSETS);
    aim_valid  = 1'b1;
    repeat ($urandom_range(2, 8)) @(negedge clk);
    ecc_on = 1'b1;
    start  = 1'b1;
    @(negedge clk);
    start = 1'b0;
    ecc_on = 1'b0;
    aim_valid = 1'b0;
    cycles = $urandom_range(10, 120);
    for (int cycle = 0; cycle < cycles; cycle++) begin
      fail_valid = ($urandom_range(99) < 50);
      fail = draw_fail($urandom_range(BANKS - 1));
      alloc_bank = BANK_W'($urandom_range(BANKS - 1));
      @(negedge clk);
    end
    fail_valid = 1'b0;
    finalize   = 1'b1;
    complete   = ($urandom_range(1) == 1);
    @(negedge clk);
    finalize = 1'b0;
    complete = 1'b0;
    wait_done(3);
    repeat ($urandom_range(20)) @(negedge clk);
    ecc_tests++;
  endtask

  initial begin
    int unsigned hot_bank;
    int unsigned rate;
    void'($urandom(32'd29));
    watched_cycles = 0;
    answers = 0;
    ecc_tests = 0;
    counts_held = 0;
    spares_held = 0;
    bank_writes = 0;
    aim_valid = 1'b0;
    aim_offset = '0;
    ecc_on = 1'b0;
    reset_inputs();

    // Hold the reset state through a first syndrome-logging test
    ecc_test();

    for (int segment = 0; segment < SEGMENTS; segment++) begin
      start_bypass_test();
      hot_bank = $urandom_range(BANKS - 1);
      rate = $urandom_range(5, 40);

      // Present fails while the FIFO has room
      for (int cycle = 0; cycle < BYPASS_CYCLES; cycle++) present_fail(hot_bank, rate);

      // End the bypass test and let the analysis finish
      finalize_bypass_test();
      wait_done(DRAIN_LIMIT);

      // Run one to three syndrome-logging tests on the result, then reset now and then
      repeat ($urandom_range(1, 3)) ecc_test();
      if (segment % 8 == 7) begin
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
        ecc_test();
      end
      if ((segment + 1) % 10 == 0) begin
        $display("ra_ecc_window: %0d segments, %0d syndrome-logging tests, %0d cycles compared",
                 segment + 1, ecc_tests, watched_cycles);
      end
    end

    // Require held counts, held spares and bank writes to have been compared
    $display("ra_ecc_window: %0d answers, %0d count and %0d spare count cycles, %0d bank writes",
             answers, counts_held, spares_held, bank_writes);
    if (watched_cycles < 2000 || answers < 200 || counts_held < 20 || spares_held < 20 ||
        bank_writes < 20) begin
      fail_out("too little exercised");
    end
    $display("1 passed, 0 failed");
    $finish;
  end

endmodule
