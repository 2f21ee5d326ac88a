// Analyzer input path harness random run

module aq_ra_input_formal_tb;

  import aq_pkg::*;

  localparam int unsigned SEGMENTS = 40;
  localparam int unsigned SEGMENT_CYCLES = 1500;
  localparam int unsigned DRAIN_LIMIT = 200_000;

  logic clk;
  logic rst_n;
  logic start;
  bank_used_t [BANKS-1:0] seed;
  logic fail_valid;
  fail_rec_t fail;
  logic finalize;
  logic complete;
  logic [BANK_W-1:0] alloc_bank;
  rbus_req_t rbus;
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

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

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

  // Draw a fail from a few rows and columns, so that lines fill and promote
  function automatic fail_rec_t draw_fail(input int unsigned hot_bank);
    fail_rec_t record;
    record = '0;
    record.bank = BANK_W'(($urandom_range(3) == 0) ? $urandom_range(BANKS - 1) : hot_bank);
    record.row = ROW_W'($urandom_range(40));
    record.col = COL_W'($urandom_range(15));
    record.mask = CW_W'({$urandom, $urandom});
    return record;
  endfunction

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
    rst_n = 1'b0;
    start = 1'b0;
    seed = '0;
    fail_valid = 1'b0;
    fail = '0;
    finalize = 1'b0;
    complete = 1'b0;
    alloc_bank = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int segment = 0; segment < SEGMENTS; segment++) begin
      // Start with a few banks that have no spare left, so their fails are dropped
      @(negedge clk);
      for (int b = 0; b < BANKS; b++) begin
        seed[b].rows = ($urandom_range(5) == 0) ? SPARE_ROW_CNT_W'(SPARE_ROWS) :
            SPARE_ROW_CNT_W'($urandom_range(3));
        seed[b].cols = ($urandom_range(5) == 0) ? SPARE_COL_CNT_W'(SPARE_COLS) :
            SPARE_COL_CNT_W'($urandom_range(2));
      end
      start = 1'b1;
      @(negedge clk);
      start = 1'b0;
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
        fail_valid = ($urandom_range(99) < rate) && (u_dut.level != ANA_LEVEL_W'(ANA_FIFO_DEPTH));
        fail = draw_fail(hot_bank);
        alloc_bank = BANK_W'($urandom_range(BANKS - 1));
        @(negedge clk);
      end
      fail_valid = 1'b0;

      // End the test and let every fail leave the path
      finalize   = 1'b1;
      complete   = ($urandom_range(3) != 0);
      @(negedge clk);
      finalize = 1'b0;
      complete = 1'b0;
      waited   = 0;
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
