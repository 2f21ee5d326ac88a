// Analyzer unit testbench

module tb_ra;
  import aq_pkg::*;

`ifdef RA_NODE_BUDGET
  localparam int unsigned NODE_BUDGET = `RA_NODE_BUDGET;
`else
  localparam int unsigned NODE_BUDGET = 4096;
`endif

  // Compare the allocator and final states by value
  // The simulator (Verilator 5.052) crashes on a reference to an enum item inside an instance
  // specialized by a parameter, so the default build checks these values.
  localparam logic [2:0] ALLOC_IDLE = 3'd0;
  localparam logic [2:0] ALLOC_NODE = 3'd1;
  localparam logic [2:0] FINAL_ALLOC = 3'd5;

  localparam int unsigned DONE_TIMEOUT = 400_000;
  localparam longint STALL_LIMIT = 2 * DONE_TIMEOUT;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  cfg_t cfg;
  logic start;
  bank_used_t [BANKS-1:0] seed;
  logic fail_valid;
  fail_rec_t fail;
  logic [ANA_LEVEL_W-1:0] level;
  logic finalize;
  logic complete;
  logic final_done;
  bank_verdict_t [BANKS-1:0] verdict;
  logic [BANK_W-1:0] alloc_bank;
  bank_alloc_t alloc;
  rbus_req_t rbus_req;
  rbus_rsp_t rbus_rsp;

  int passed = 0;
  int failed = 0;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // End a hung run as a failure
  // The limit is above DONE_TIMEOUT so the bounded waits below report first.
  longint progress_cycle = 0;
  always @(posedge clk) begin
    if (cycle - progress_cycle > STALL_LIMIT) begin
      failed++;
      $display("tb_ra: FAIL at cycle %0d: no fail accepted and no map finished for %0d cycles",
               cycle, STALL_LIMIT);
      $display("%0d passed, %0d failed", passed, failed);
      $finish;
    end
  end

  // Track how full the input FIFO gets
  int max_level = 0;
  longint full_cycles = 0;
  always @(posedge clk) begin
    if (int'(level) > max_level) max_level = int'(level);
    if (level == ANA_LEVEL_W'(ANA_FIFO_DEPTH)) full_cycles++;
  end

  // Drive and sample at the falling edge, clear of the design's updates

  // Record each bank's fullest store, its search size and a budget stop
  int peak_sparse[BANKS];
  int bank_nodes [BANKS];
  bit budget_hit [BANKS];
  always @(posedge clk) begin
    for (int b = 0; b < BANKS; b++) begin
      if (int'(u_dut.u_front.sparse_r[b]) > peak_sparse[b])
        peak_sparse[b] = int'(u_dut.u_front.sparse_r[b]);
    end
    if (u_dut.alloc_done && u_dut.state_r == FINAL_ALLOC) begin
      bank_nodes[u_dut.bank_r] = int'(u_dut.alloc_nodes);
    end
    if (u_dut.u_alloc.state_r == ALLOC_NODE && u_dut.u_alloc.uncovered != '0 &&
        int'(u_dut.u_alloc.nodes_r) >= NODE_BUDGET - 1) begin
      budget_hit[u_dut.bank_r] = 1'b1;
    end
  end

  aq_ra #(
      .NODE_BUDGET(NODE_BUDGET)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .i_cfg(cfg),
      .i_start(start),
      .i_seed(seed),
      .i_fail_valid(fail_valid),
      .i_fail(fail),
      .o_level(level),
      .i_finalize(finalize),
      .i_complete(complete),
      .o_final_done(final_done),
      .o_verdict(verdict),
      .i_alloc_bank(alloc_bank),
      .o_alloc(alloc),
      .i_rbus(rbus_req),
      .o_rbus(rbus_rsp)
  );

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("tb_ra: FAIL at cycle %0d: %s", cycle, what);
    end
  endtask

  // Read one window register
  task automatic rbus_read(input logic [7:0] addr, output logic [31:0] data, output logic err);
    @(negedge clk);
    rbus_req <= '{valid: 1'b1, write: 1'b0, addr: addr, wdata: '0};
    @(negedge clk);
    rbus_req <= '0;
    while (!rbus_rsp.ready) @(negedge clk);
    data = rbus_rsp.rdata;
    err  = rbus_rsp.err;
  endtask

  task automatic rbus_write(input logic [7:0] addr, input logic [31:0] data, output logic err);
    @(negedge clk);
    rbus_req <= '{valid: 1'b1, write: 1'b1, addr: addr, wdata: data};
    @(negedge clk);
    rbus_req <= '0;
    while (!rbus_rsp.ready) @(negedge clk);
    err = rbus_rsp.err;
  endtask

  // Window image
  // The fixed registers come first, the counters low word first, then the allocation registers
  // of every bank as ALLOC_BANK selects it.
  localparam int unsigned FIXED_WORDS = 23;
  localparam int unsigned BANK_WORDS = 1 + SPARE_ROWS + SPARE_COLS;
  localparam int unsigned WINDOW_WORDS = FIXED_WORDS + BANKS * BANK_WORDS;
  typedef logic [WINDOW_WORDS-1:0][31:0] window_t;

  // Give the offset of one image word
  function automatic logic [7:0] window_offset(input int index);
    int k;
    if (index < 6) return 8'(4 * index);
    if (index < FIXED_WORDS - 5) return 8'h20 + 8'(4 * (index - 6));
    if (index < FIXED_WORDS) begin
      case (index - (FIXED_WORDS - 5))
        0: return 8'h50;
        1: return 8'h5C;
        2: return 8'h54;
        3: return 8'h60;
        default: return 8'h58;
      endcase
    end
    k = (index - FIXED_WORDS) % BANK_WORDS;
    return (k == 0) ? 8'h14 : 8'h20 + 8'(4 * (k - 1));
  endfunction

  // Name one image word
  function automatic string window_word(input int index);
    if (index < FIXED_WORDS) return $sformatf("offset %02x", window_offset(index));
    return $sformatf(
        "bank %0d offset %02x", (index - FIXED_WORDS) / BANK_WORDS, window_offset(index)
    );
  endfunction

  // Read the whole window, restoring ALLOC_BANK at the end
  task automatic read_window(output window_t image, output int errors);
    logic err;
    errors = 0;
    for (int k = 0; k < FIXED_WORDS; k++) begin
      rbus_read(window_offset(k), image[k], err);
      errors += int'(err);
    end
    for (int b = 0; b < BANKS; b++) begin
      rbus_write(8'h10, 32'(b), err);
      errors += int'(err);
      for (int k = 0; k < BANK_WORDS; k++) begin
        rbus_read(window_offset(FIXED_WORDS + k), image[FIXED_WORDS+b*BANK_WORDS+k], err);
        errors += int'(err);
      end
    end
    rbus_write(8'h10, image[4], err);
    errors += int'(err);
  endtask

  // Compare a window image with an earlier one, naming the first words that differ
  task automatic compare_window(input window_t expected, input window_t seen, input int errors,
                                input string label);
    int differ;
    differ = 0;
    for (int k = 0; k < WINDOW_WORDS; k++) begin
      if (seen[k] != expected[k]) begin
        if (differ < 4) begin
          $display("tb_ra: %0s: %0s reads %08x, expected %08x", label, window_word(k), seen[k],
                   expected[k]);
        end
        differ++;
      end
    end
    check(differ == 0 && errors == 0, $sformatf(
          "%0s: %0d of %0d window words changed, %0d errors", label, differ, WINDOW_WORDS, errors));
  endtask

  // Read STATUS until final done, and count the reads that differ from the given value
  task automatic watch_status(input logic [31:0] expected, output int reads, output int changed);
    logic [31:0] data;
    logic err;
    reads   = 0;
    changed = 0;
    do begin
      rbus_read(8'h00, data, err);
      reads++;
      changed += int'(err || data != expected);
    end while (!final_done && reads < DONE_TIMEOUT);
  endtask

  // Read a split counter, low word first
  task automatic read_counter(input logic [7:0] lo_addr, input logic [7:0] hi_addr,
                              output logic [63:0] value);
    logic [31:0] lo;
    logic [31:0] hi;
    logic err_lo;
    logic err_hi;
    rbus_read(lo_addr, lo, err_lo);
    rbus_read(hi_addr, hi, err_hi);
    check(!err_lo && !err_hi, $sformatf("counter read at %02x and %02x", lo_addr, hi_addr));
    value = {hi, lo};
  endtask

  // Feed one fail a cycle
  task automatic feed_burst(input int bank, input int count);
    for (int k = 0; k < count; k++) begin
      @(negedge clk);
      while (level >= ANA_LEVEL_W'(ANA_FIFO_DEPTH - 1)) begin
        fail_valid <= 1'b0;
        @(negedge clk);
      end
      fail_valid <= 1'b1;
      fail.bank  <= BANK_W'(bank);
      fail.row   <= ROW_W'(100 + k);
      fail.col   <= COL_W'(k % 3);
      fail.mask  <= DATA_W'($urandom);
    end
    @(negedge clk);
    fail_valid <= 1'b0;
  endtask

  task automatic wait_idle();
    logic [31:0] status;
    logic err;
    do begin
      rbus_read(8'h00, status, err);
    end while (!status[3]);
  endtask

  // Carry the analyzed and dropped counters across their low halves
  task automatic check_counter_carry();
    localparam logic [63:0] ANALYZED_PRESET = 64'h0000_0000_FFFF_FFF0;
    localparam logic [63:0] DROPPED_PRESET = 64'h0000_0000_FFFF_FFFE;
    localparam int BURST = 40;
    logic [63:0] value;
    logic [63:0] last;
    logic [31:0] data;
    logic err;
    int bad_reads;

    $display("tb_ra: carrying the analyzed and dropped counters across the low half");
    @(negedge clk);
    for (int b = 0; b < BANKS; b++) begin
      seed[b].rows <= (b == 1) ? SPARE_ROW_CNT_W'(SPARE_ROWS) : '0;
      seed[b].cols <= (b == 1) ? SPARE_COL_CNT_W'(SPARE_COLS) : '0;
    end
    start <= 1'b1;
    @(negedge clk);
    start <= 1'b0;

    // Check that a high word read before its low word returns 0
    rbus_read(8'h5C, data, err);
    check(!err && data == '0, "ANALYZED_HI before any ANALYZED_LO read");

    // Jump the low halves close to their wrap
    $assertoff(0, u_dut.u_analyzed);
    $assertoff(0, u_dut.u_dropped);
    u_dut.u_analyzed.lo_r = ANALYZED_PRESET[31:0];
    u_dut.u_dropped.lo_r  = DROPPED_PRESET[31:0];
    @(posedge clk);
    @(negedge clk);
    $asserton(0, u_dut.u_analyzed);
    $asserton(0, u_dut.u_dropped);

    // Read during a burst across the wrap
    last = ANALYZED_PRESET;
    bad_reads = 0;
    fork
      feed_burst(0, BURST);
      repeat (8) begin
        read_counter(8'h50, 8'h5C, value);
        if (value < last || value > ANALYZED_PRESET + BURST) bad_reads++;
        last = value;
      end
    join
    check(bad_reads == 0, $sformatf("%0d inconsistent ANALYZED reads during the wrap", bad_reads));
    wait_idle();
    read_counter(8'h50, 8'h5C, value);
    check(value == ANALYZED_PRESET + BURST, $sformatf(
          "ANALYZED after the wrap: %016x, expected %016x", value, ANALYZED_PRESET + BURST));

    // Kill bank 1 with its first fail, then drop the rest across the wrap
    feed_burst(1, 6);
    wait_idle();
    read_counter(8'h54, 8'h60, value);
    check(value == DROPPED_PRESET + 5, $sformatf(
          "DROPPED after the wrap: %016x, expected %016x", value, DROPPED_PRESET + 5));
    read_counter(8'h50, 8'h5C, value);
    check(value == ANALYZED_PRESET + BURST + 1, $sformatf(
          "ANALYZED with the killing fail: %016x", value));
    rbus_read(8'h0C, data, err);
    check(data[1] && !data[0], $sformatf("early mask %08x after the no-spare bank", data));
  endtask

  // Send one fail after a number of idle cycles
  task automatic send_fail(input int bank, input int row, input int col, input int gap,
                           input int pattern = 0);
    repeat (gap) begin
      @(negedge clk);
      fail_valid <= 1'b0;
    end
    @(negedge clk);
    fail_valid <= 1'b0;
    while (level >= ANA_LEVEL_W'(ANA_FIFO_DEPTH)) @(negedge clk);
    fail_valid <= 1'b1;
    fail.bank <= BANK_W'(bank);
    fail.row <= ROW_W'(row);
    fail.col <= COL_W'(col);
    fail.mask <= DATA_W'($urandom);
    fail.pattern <= PAT_IDX_W'(pattern);
    progress_cycle = cycle;
  endtask

  // Follow the fail that passes the sparse bound at a fixed spacing
  // Bank 2 is left with one spare row and one spare column, so its bound is 2. In the cascade
  // setup the passing fail promotes row 40 and the bound is passed when the cascade ends.
  task automatic check_bound_followers();
    localparam int BANK = 2;
    localparam int OTHER = 3;
    int setup_row[$];
    int setup_col[$];
    int pass_row;
    int pass_col;
    int follow_bank[5];
    int follow_row[5];
    int follow_col[5];
    int expect_analyzed;
    int expect_dropped;
    int index;
    logic [63:0] analyzed;
    logic [63:0] dropped;
    logic [31:0] early;
    logic err;
    string label;

    $display("tb_ra: following the fail that passes the sparse bound");
    for (int cascade = 0; cascade < 2; cascade++) begin
      // Choose the setup, the passing fail and the followers
      if (cascade == 0) begin
        setup_row  = '{5, 5, 10, 20};
        setup_col  = '{0, 1, 1, 2};
        pass_row   = 30;
        pass_col   = 3;
        follow_row = '{30, 50, 30, 5, 60};
        follow_col = '{4, 6, 3, 9, 7};
      end else begin
        setup_row  = '{10, 20, 30, 40};
        setup_col  = '{1, 2, 3, 4};
        pass_row   = 40;
        pass_col   = 5;
        follow_row = '{30, 50, 20, 40, 60};
        follow_col = '{4, 6, 2, 9, 7};
      end
      follow_bank = '{BANK, BANK, BANK, BANK, OTHER};

      for (int gap = 0; gap < 3; gap++) begin
        for (int first = 0; first < 5; first++) begin
          // Start with the seeds
          @(negedge clk);
          for (int b = 0; b < BANKS; b++) begin
            seed[b].rows <= (b == BANK) ? SPARE_ROW_CNT_W'(SPARE_ROWS - 2) : '0;
            seed[b].cols <= (b == BANK) ? SPARE_COL_CNT_W'(SPARE_COLS - 1) : '0;
          end
          start <= 1'b1;
          @(negedge clk);
          start <= 1'b0;

          // Bring the bank to its bound
          foreach (setup_row[k]) send_fail(BANK, setup_row[k], setup_col[k], 2);
          @(negedge clk);
          fail_valid <= 1'b0;
          wait_idle();

          // Pass the bound, then send the followers from the chosen one on
          send_fail(BANK, pass_row, pass_col, 0);
          expect_analyzed = setup_row.size() + 1;
          expect_dropped  = 0;
          for (int k = 0; k < 5; k++) begin
            index = (first + k) % 5;
            send_fail(follow_bank[index], follow_row[index], follow_col[index], gap);
            if (follow_bank[index] == BANK) expect_dropped++;
            else expect_analyzed++;
          end
          @(negedge clk);
          fail_valid <= 1'b0;
          wait_idle();

          // Check the counters and the early mask
          read_counter(8'h50, 8'h5C, analyzed);
          read_counter(8'h54, 8'h60, dropped);
          rbus_read(8'h0C, early, err);
          label = $sformatf(
              "bound %0s, gap %0d, first follower %0d",
              cascade ? "after a cascade" : "plain",
              gap,
              first
          );
          check(analyzed == 64'(expect_analyzed) && dropped == 64'(expect_dropped), $sformatf(
                "%0s: ANALYZED %0d DROPPED %0d, expected %0d and %0d",
                label,
                analyzed,
                dropped,
                expect_analyzed,
                expect_dropped
                ));
          check(!err && early[BANK] && !early[OTHER], $sformatf("%0s: early mask %08x", label, early
                ));
        end
      end
    end
  endtask

  // Pulse the start with the given mode and seeds
  task automatic start_test(input logic ecc_on, input bank_used_t [BANKS-1:0] seeds);
    @(negedge clk);
    cfg.ecc_on <= ecc_on;
    seed <= seeds;
    start <= 1'b1;
    @(negedge clk);
    start <= 1'b0;
  endtask

  // End a test and count the cycles until final done
  // The count is 1 when final done is 1 in the first cycle after the finalize pulse.
  task automatic finish_test(input logic test_complete, output int latency);
    @(negedge clk);
    fail_valid <= 1'b0;
    finalize   <= 1'b1;
    complete   <= test_complete;
    @(negedge clk);
    finalize <= 1'b0;
    complete <= 1'b0;
    latency = 1;
    while (!final_done && latency < DONE_TIMEOUT) begin
      @(negedge clk);
      latency++;
    end
  endtask

  // Keep the verdicts and allocations of a bypass test through tests with ECC on
  // Bank LINES gets must-repair row 7 and column 20 and a sparse fault on row 300. Bank DEAD has
  // no spare left, so its first fail condemns it and its second is dropped. Bank TIGHT has one
  // spare of each kind and two sparse faults, so its cover uses both and it stays in the match
  // stage with more faults than its bound, as the last bank searched.
  task automatic check_ecc_tests();
    localparam int LINES = 1;
    localparam int DEAD = 3;
    localparam int TIGHT = 5;
    localparam int ANALYZED = 17;
    localparam int DROPPED = 1;
    bank_verdict_t expect_verdict[BANKS];
    bank_alloc_t expect_alloc[BANKS];
    bank_used_t [BANKS-1:0] seeds;
    logic [63:0] analyzed;
    logic [63:0] dropped;
    logic [31:0] nodes;
    logic [31:0] data;
    logic err;
    int latency;
    int bypass_latency;
    int early_done;
    int level_seen;
    int changed;
    window_t bypass_image;
    window_t image;
    int errors;
    int status_reads;
    int status_changed;
    string label;

    $display("tb_ra: keeping the bypass analysis through tests with ECC on");

    // Model the bypass test
    for (int b = 0; b < BANKS; b++) begin
      expect_verdict[b] = '{complete: 1'b1, verdict: VERDICT_REPAIRABLE};
      expect_alloc[b]   = '0;
    end
    expect_verdict[DEAD].verdict = VERDICT_UNREPAIRABLE;
    expect_alloc[LINES].rows = 2;
    expect_alloc[LINES].row_addr[0] = ROW_W'(7);
    expect_alloc[LINES].row_addr[1] = ROW_W'(300);
    expect_alloc[LINES].cols = 1;
    expect_alloc[LINES].col_addr[0] = COL_W'(20);
    expect_alloc[TIGHT].rows = 1;
    expect_alloc[TIGHT].row_addr[0] = ROW_W'(300);
    expect_alloc[TIGHT].cols = 1;
    expect_alloc[TIGHT].col_addr[0] = COL_W'(10);

    // Run the bypass test
    seeds = '0;
    seeds[DEAD] = '{rows: SPARE_ROW_CNT_W'(SPARE_ROWS), cols: SPARE_COL_CNT_W'(SPARE_COLS)};
    seeds[TIGHT] = '{
        rows: SPARE_ROW_CNT_W'(SPARE_ROWS - 1),
        cols: SPARE_COL_CNT_W'(SPARE_COLS - 1)
    };
    start_test(1'b0, seeds);
    for (int k = 1; k <= 5; k++) send_fail(LINES, 7, k, 2);
    for (int k = 0; k < 8; k++) send_fail(LINES, 50 + k, 20, 2);
    send_fail(LINES, 300, 9, 2);
    send_fail(DEAD, 12, 12, 2);
    send_fail(DEAD, 13, 13, 2);
    send_fail(TIGHT, 300, 9, 2);
    send_fail(TIGHT, 400, 10, 2);
    finish_test(1'b1, latency);
    check(final_done, "bypass test: final done");
    rbus_read(8'h58, nodes, err);
    check(!err && nodes != '0, $sformatf("bypass test: NODES %0d", nodes));
    read_window(bypass_image, errors);
    check(errors == 0 && bypass_image[0] == 32'h0000_000D && bypass_image[3] == 32'(1 << DEAD),
          $sformatf(
          "bypass test: window status %08x, early mask %08x, %0d errors",
          bypass_image[0],
          bypass_image[3],
          errors
          ));

    // Check the bypass test, then a complete and an incomplete test with ECC on
    for (int pass = 0; pass < 3; pass++) begin
      label = (pass == 0) ? "bypass test" : ((pass == 1) ? "complete test with ECC on" :
          "incomplete test with ECC on");
      if (pass > 0) begin
        check(final_done, {label, ": final done before the start"});
        start_test(1'b1, '0);
        changed = 0;
        for (int b = 0; b < BANKS; b++) changed += (verdict[b] != expect_verdict[b]);
        check(!final_done && changed == 0 && level == '0, $sformatf(
              "%0s: state after the start, final done %0d, %0d verdicts changed, level %0d",
              label,
              final_done,
              changed,
              level
              ));

        // Send a word-line fault and fails in the analyzed banks, one a cycle, and read the
        // whole window meanwhile
        early_done = 0;
        level_seen = 0;
        fork
          begin
            for (int k = 0; k < 88; k++) begin
              int bank;
              bank = (k % 3 == 0) ? LINES : ((k % 3 == 1) ? DEAD : TIGHT);
              fail_valid <= 1'b1;
              fail.bank  <= BANK_W'((k < 64) ? 0 : bank);
              fail.row   <= ROW_W'((k < 64) ? 900 : 600 + k);
              fail.col   <= COL_W'(k % 64);
              fail.mask  <= CW_W'($urandom);
              @(negedge clk);
              early_done += final_done;
              level_seen += (level != '0);
            end
            fail_valid <= 1'b0;
            repeat (40) begin
              @(negedge clk);
              early_done += final_done;
              level_seen += (level != '0);
            end
          end
          read_window(image, errors);
        join
        compare_window(bypass_image, image, errors, {label, ", during the test"});
        check(early_done == 0 && level_seen == 0, $sformatf(
              "%0s: %0d cycles with final done and %0d with fails queued before the end",
              label,
              early_done,
              level_seen
              ));
        rbus_read(8'h0C, data, err);
        check(!err && data == 32'(1 << DEAD), $sformatf(
              "%0s: early mask %08x before the end", label, data));
        progress_cycle = cycle;
        fork
          finish_test(pass == 1, latency);
          watch_status(bypass_image[0], status_reads, status_changed);
        join
        check(latency == 3, $sformatf(
              "%0s: final done %0d cycles after the finalize, expected 3", label, latency));
        check(status_changed == 0, $sformatf(
              "%0s: %0d of %0d status reads around the finalize changed",
              label,
              status_changed,
              status_reads
              ));
        read_window(image, errors);
        compare_window(bypass_image, image, errors, {label, ", after the test"});
      end

      // Compare the verdicts and allocations with the model
      for (int b = 0; b < BANKS; b++) begin
        @(negedge clk);
        alloc_bank <= BANK_W'(b);
        @(negedge clk);
        @(negedge clk);
        check(verdict[b] == expect_verdict[b] && alloc == expect_alloc[b], $sformatf(
              "%0s: bank %0d verdict %0d/%0d, %0d rows, %0d columns",
              label,
              b,
              verdict[b].complete,
              verdict[b].verdict,
              alloc.rows,
              alloc.cols
              ));
      end

      // Compare the window with the model
      rbus_read(8'h0C, data, err);
      check(!err && data == 32'(1 << DEAD), $sformatf("%0s: early mask %08x", label, data));
      read_counter(8'h50, 8'h5C, analyzed);
      read_counter(8'h54, 8'h60, dropped);
      check(analyzed == 64'(ANALYZED) && dropped == 64'(DROPPED), $sformatf(
            "%0s: ANALYZED %0d DROPPED %0d, expected %0d and %0d",
            label,
            analyzed,
            dropped,
            ANALYZED,
            DROPPED
            ));
      rbus_read(8'h58, data, err);
      check(!err && data == nodes, $sformatf("%0s: NODES %0d, expected %0d", label, data, nodes));
      rbus_read(8'h00, data, err);
      check(!err && data[3:0] == 4'b1101 && data[15:8] == '0, $sformatf(
            "%0s: status %08x", label, data));
    end

    // Analyze again in bypass
    start_test(1'b0, '0);
    changed = 0;
    for (int b = 0; b < BANKS; b++)
      changed += (verdict[b] != '{complete: 1'b0, verdict: VERDICT_ANALYZING});
    check(!final_done && changed == 0, "bypass test after ECC on: state after the start");
    read_counter(8'h50, 8'h5C, analyzed);
    check(analyzed == '0, $sformatf("bypass test after ECC on: ANALYZED %0d at the start", analyzed
          ));
    rbus_read(8'h0C, data, err);
    check(data == '0, $sformatf("bypass test after ECC on: early mask %08x at the start", data));
    send_fail(2, 33, 3, 2);
    finish_test(1'b1, bypass_latency);
    @(negedge clk);
    alloc_bank <= BANK_W'(2);
    @(negedge clk);
    @(negedge clk);
    check(verdict[2] == '{complete: 1'b1, verdict: VERDICT_REPAIRABLE}
          && alloc.rows == 1 && alloc.row_addr[0] == ROW_W'(33) && alloc.cols == 0,
          "bypass test after ECC on: new allocation of bank 2");
    check(verdict[DEAD] == '{complete: 1'b1, verdict: VERDICT_REPAIRABLE},
          "bypass test after ECC on: the bank without spares is analyzed again");
    read_counter(8'h50, 8'h5C, analyzed);
    check(analyzed == 64'd1, $sformatf("bypass test after ECC on: ANALYZED %0d", analyzed));
    check(bypass_latency > 1, $sformatf(
          "bypass test after ECC on: final done after %0d cycles", bypass_latency));
    $display("tb_ra: final done 3 cycles after the finalize with ECC on, %0d cycles in bypass",
             bypass_latency);
    progress_cycle = cycle;
  endtask

  // Leave the window as reset left it through a test with ECC on
  task automatic check_ecc_after_reset();
    bank_used_t [BANKS-1:0] seeds;
    window_t expected;
    window_t image;
    int errors;
    int latency;
    int status_reads;
    int status_changed;

    $display("tb_ra: keeping the reset window through a test with ECC on");
    expected = '0;
    expected[0] = 32'h0000_0008;
    read_window(image, errors);
    compare_window(expected, image, errors, "window after reset");

    // Run the test with seeds and fails that a bypass test would analyze
    for (int b = 0; b < BANKS; b++) seeds[b] = '{rows: SPARE_ROW_CNT_W'(b % 3), cols: '0};
    start_test(1'b1, seeds);
    fork
      begin
        for (int k = 0; k < 96; k++) begin
          fail_valid <= 1'b1;
          fail.bank  <= BANK_W'(k % BANKS);
          fail.row   <= ROW_W'(20 + k % 5);
          fail.col   <= COL_W'(k % 7);
          fail.mask  <= CW_W'($urandom);
          @(negedge clk);
        end
        fail_valid <= 1'b0;
      end
      read_window(image, errors);
    join
    compare_window(expected, image, errors, "test with ECC on after reset, during the test");
    fork
      finish_test(1'b1, latency);
      watch_status(expected[0], status_reads, status_changed);
    join
    check(latency == 3 && status_changed == 0, $sformatf(
          "test with ECC on after reset: done after %0d cycles, %0d of %0d status reads changed",
          latency,
          status_changed,
          status_reads
          ));
    read_window(image, errors);
    compare_window(expected, image, errors, "test with ECC on after reset, after the test");
    check(verdict[0].verdict == VERDICT_NOT_ANALYZED && !verdict[0].complete,
          "test with ECC on after reset: verdict");

    // Return to bypass for the checks that pulse the start directly
    @(negedge clk);
    cfg.ecc_on <= 1'b0;
    progress_cycle = cycle;
  endtask

  initial begin
    string maps_path;
    string out_path;
    int maps_fd;
    int out_fd;
    int rc;
    int banks;
    int map_id;
    int map_complete;
    int count;
    int seed_rows[BANKS];
    int seed_cols[BANKS];
    int fail_bank[$];
    int fail_row[$];
    int fail_col[$];
    int fail_gap[$];
    int maps_done;
    int window_every;
    int reset_map;
    int restart_map;
    logic [31:0] data;
    logic [31:0] early;
    logic [31:0] verdict_lo;
    logic [31:0] verdict_hi;
    logic [31:0] analyzed;
    logic [31:0] dropped;
    logic err;
    int waited;

    if (!$value$plusargs("maps=%s", maps_path) || !$value$plusargs("out=%s", out_path)) begin
      $display("tb_ra: FAIL, +maps= and +out= are required");
      $display("0 passed, 1 failed");
      $finish;
    end
    if (!$value$plusargs("window_every=%d", window_every)) window_every = 1;
    if (!$value$plusargs("reset_map=%d", reset_map)) reset_map = 3;
    if (!$value$plusargs("restart_map=%d", restart_map)) restart_map = 7;
    maps_fd = $fopen(maps_path, "r");
    out_fd  = $fopen(out_path, "w");
    if (maps_fd == 0 || out_fd == 0) begin
      $display("tb_ra: FAIL, cannot open %s or %s", maps_path, out_path);
      $display("0 passed, 1 failed");
      $finish;
    end
    rc = $fscanf(maps_fd, "%d", banks);
    if (rc != 1 || banks != BANKS) begin
      $display("tb_ra: FAIL, map file is for %0d banks, build has %0d", banks, BANKS);
      $display("0 passed, 1 failed");
      $finish;
    end

    cfg = '0;
    start = 1'b0;
    seed = '0;
    fail_valid = 1'b0;
    fail = '0;
    finalize = 1'b0;
    complete = 1'b0;
    alloc_bank = '0;
    rbus_req = '0;
    repeat (4) @(negedge clk);
    rst_n <= 1'b1;
    @(negedge clk);

`ifndef RA_NODE_BUDGET
    check(
        ALLOC_IDLE == u_dut.u_alloc.AL_IDLE && ALLOC_NODE == u_dut.u_alloc.AL_NODE &&
          FINAL_ALLOC == u_dut.FN_ALLOC,
        "state values used by the monitors");
`endif

    // Check the idle state after reset
    check(verdict[0].verdict == VERDICT_NOT_ANALYZED && !final_done, "reset verdict");
    check_ecc_after_reset();
    check_counter_carry();
    check_bound_followers();
    check_ecc_tests();

    maps_done = 0;
    while (!$feof(
        maps_fd
    )) begin
      rc = $fscanf(maps_fd, "%d %d %d", map_id, map_complete, count);
      if (rc != 3) break;
      for (int b = 0; b < BANKS; b++) begin
        rc = $fscanf(maps_fd, "%d %d", seed_rows[b], seed_cols[b]);
      end
      fail_bank.delete();
      fail_row.delete();
      fail_col.delete();
      fail_gap.delete();
      for (int k = 0; k < count; k++) begin
        int bank_value, row_value, col_value, gap_value;
        rc = $fscanf(maps_fd, "%d %d %d %d", bank_value, row_value, col_value, gap_value);
        fail_bank.push_back(bank_value);
        fail_row.push_back(row_value);
        fail_col.push_back(col_value);
        fail_gap.push_back(gap_value);
      end

      // Reset once in mid-traffic, then run the same map again from its start
      for (
          int pass = 0; pass < ((map_id == reset_map || map_id == restart_map) ? 2 : 1); pass++
      ) begin
        int feed_count;
        feed_count = (map_id == reset_map && pass == 0) ? count / 2 : count;

        // Start with the seeds
        @(negedge clk);
        for (int b = 0; b < BANKS; b++) begin
          peak_sparse[b] = 0;
          bank_nodes[b]  = 0;
          budget_hit[b]  = 1'b0;
        end
        for (int b = 0; b < BANKS; b++) begin
          seed[b].rows <= SPARE_ROW_CNT_W'(seed_rows[b]);
          seed[b].cols <= SPARE_COL_CNT_W'(seed_cols[b]);
        end
        start <= 1'b1;
        @(negedge clk);
        start <= 1'b0;
        check(!final_done && verdict[0].verdict == VERDICT_ANALYZING && level == '0, $sformatf(
              "map %0d: state after start", map_id));

        // Feed the fails whenever the input FIFO has room
        for (int k = 0; k < feed_count; k++) begin
          send_fail(fail_bank[k], fail_row[k], fail_col[k], fail_gap[k], k);
        end
        @(negedge clk);
        fail_valid <= 1'b0;

        // Restart while the allocator is in the middle of a search
        if (map_id == restart_map && pass == 0) begin
          finalize <= 1'b1;
          complete <= 1'b1;
          @(negedge clk);
          finalize <= 1'b0;
          complete <= 1'b0;
          waited = 0;
          while (u_dut.u_alloc.state_r == ALLOC_IDLE && waited < DONE_TIMEOUT) begin
            @(negedge clk);
            waited++;
          end
          repeat (10) @(negedge clk);
          check(!final_done && u_dut.u_alloc.state_r != ALLOC_IDLE, $sformatf(
                "map %0d: still allocating before the restart", map_id));
          $display("tb_ra: map %0d restarted during its allocation, running it again", map_id);
          continue;
        end

        if (feed_count != count) begin
          rst_n <= 1'b0;
          repeat (3) @(negedge clk);

          // Read the window in the first cycle after the reset
          rst_n <= 1'b1;
          rbus_req <= '{valid: 1'b1, write: 1'b0, addr: 8'h54, wdata: '0};
          @(negedge clk);
          rbus_req <= '0;
          check(rbus_rsp.ready && !rbus_rsp.err && rbus_rsp.rdata == '0,
                "window read in the first cycle after reset");
          check(level == '0 && !final_done && verdict[0].verdict == VERDICT_NOT_ANALYZED, $sformatf(
                "map %0d: state after a reset in mid-traffic", map_id));
          $display("tb_ra: map %0d reset after %0d of %0d fails, running it again", map_id,
                   feed_count, count);
          continue;
        end
      end

      // Finalize and wait for every bank
      @(negedge clk);
      finalize <= 1'b1;
      complete <= map_complete[0];
      @(negedge clk);
      finalize <= 1'b0;
      complete <= 1'b0;
      waited = 0;
      while (!final_done && waited < DONE_TIMEOUT) begin
        @(negedge clk);
        waited++;
      end
      check(final_done, $sformatf("map %0d: final done within %0d cycles", map_id, DONE_TIMEOUT));

      // Check the verdict rules
      for (int b = 0; b < BANKS; b++) begin
        if (map_complete != 0) begin
          check(
              verdict[b].complete && (verdict[b].verdict == VERDICT_REPAIRABLE ||
                                        verdict[b].verdict == VERDICT_UNREPAIRABLE),
              $sformatf(
              "map %0d bank %0d: complete verdict, seen %0d/%0d",
              map_id,
              b,
              verdict[b].complete,
              verdict[b].verdict
              ));
        end else begin
          check(
              !verdict[b].complete && (verdict[b].verdict == VERDICT_NOT_ANALYZED ||
                                         verdict[b].verdict == VERDICT_UNREPAIRABLE),
              $sformatf(
              "map %0d bank %0d: incomplete verdict, seen %0d/%0d",
              map_id,
              b,
              verdict[b].complete,
              verdict[b].verdict
              ));
        end
      end

      // Read the window and check it against the ports and the fail count
      rbus_read(8'h0C, early, err);
      check(!err, "early mask read");
      if (maps_done % window_every == 0 || map_complete == 0) begin
        rbus_read(8'h04, verdict_lo, err);
        rbus_read(8'h08, verdict_hi, err);
        for (int b = 0; b < BANKS; b++) begin
          data = (b < 8) ? verdict_lo >> (4 * b) : verdict_hi >> (4 * (b - 8));
          check(data[2:0] == verdict[b], $sformatf("map %0d bank %0d: window verdict", map_id, b));
        end
        rbus_read(8'h50, analyzed, err);
        rbus_read(8'h54, dropped, err);
        check(analyzed + dropped == count, $sformatf(
              "map %0d: analyzed %0d + dropped %0d != %0d fails", map_id, analyzed, dropped, count
              ));
        rbus_read(8'h00, data, err);
        check(data[0] == 1'b1 && data[2] == map_complete[0], $sformatf(
              "map %0d: status %08x", map_id, data));
        rbus_read(8'hFC, data, err);
        check(err, "undefined offset answers with an error");
      end

      // Record every bank
      for (int b = 0; b < BANKS; b++) begin
        @(negedge clk);
        alloc_bank <= BANK_W'(b);
        @(negedge clk);
        @(negedge clk);
        $fwrite(out_fd, "%0d %0d %0d %0d %0d %0d", map_id, b, verdict[b].verdict,
                verdict[b].complete, early[b], alloc.rows);
        for (int k = 0; k < int'(alloc.rows); k++) $fwrite(out_fd, " %0d", alloc.row_addr[k]);
        $fwrite(out_fd, " %0d", alloc.cols);
        for (int k = 0; k < int'(alloc.cols); k++) $fwrite(out_fd, " %0d", alloc.col_addr[k]);
        $fwrite(out_fd, " %0d %0d %0d\n", peak_sparse[b], bank_nodes[b], budget_hit[b]);
      end

      // Compare the window allocation of one bank with the port
      if (maps_done % window_every == 0) begin
        alloc_bank <= BANK_W'(maps_done % BANKS);
        rbus_write(8'h10, 32'(maps_done % BANKS), err);
        check(!err, "alloc bank select write");
        @(negedge clk);
        rbus_read(8'h14, data, err);
        check(data[3:0] == alloc.rows && data[10:8] == alloc.cols, $sformatf(
              "map %0d: window allocation count", map_id));
        if (alloc.rows != 0) begin
          rbus_read(8'h20, data, err);
          check(data[ROW_W-1:0] == alloc.row_addr[0], $sformatf(
                "map %0d: window first spare row", map_id));
        end
      end

      maps_done++;
      progress_cycle = cycle;
      if (maps_done % 500 == 0) begin
        $display("tb_ra: %0d maps run, cycle %0d, %0d checks passed, %0d failed", maps_done, cycle,
                 passed, failed);
        $fflush();
      end
    end

    $fclose(out_fd);
    $display("tb_ra: %0d maps run in %0d cycles", maps_done, cycle);
    $display("tb_ra: input FIFO peaked at %0d entries and was full for %0d cycles", max_level,
             full_cycles);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
