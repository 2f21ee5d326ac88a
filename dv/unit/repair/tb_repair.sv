// Repair and fuse interface bench

`timescale 1ps / 1ps

module tb_repair;
  import aq_pkg::*;

  localparam int unsigned CLK_HALF = 1042;
  localparam int unsigned L = REP_CHAIN_LEN;
  localparam int unsigned FUSE_WORDS = 1 << FUSE_AW;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  cfg_t cfg;
  logic soft_cmd = 1'b0;
  logic fuse = 1'b0;
  logic test_start = 1'b0;
  logic busy;
  logic done;
  logic loading;
  rep_err_e err;
  bank_verdict_t [CHANNELS-1:0][BANKS-1:0] verdict;
  logic [BANK_W-1:0] alloc_bank;
  bank_alloc_t [CHANNELS-1:0] alloc;
  bank_used_t [CHANNELS-1:0][BANKS-1:0] used;
  logic rep_shift;
  logic rep_update;
  logic [CHANNELS-1:0] rep_sdo;
  logic [CHANNELS-1:0] rep_sdi;
  logic fuse_req;
  logic fuse_ack = 1'b0;
  logic fuse_write;
  logic [FUSE_AW-1:0] fuse_addr;
  logic [FUSE_DW-1:0] fuse_wdata;
  logic [FUSE_DW-1:0] fuse_rdata = '0;
  rbus_req_t rbus_req = '0;
  rbus_rsp_t rbus_rsp;

  int passed = 0;
  int failed = 0;

  // Record reads during commands and the load
  typedef enum int {
    PHASE_SOFT = 0,
    PHASE_FUSE = 1,
    PHASE_LOAD = 2
  } read_phase_e;
  localparam int unsigned REC_WAIT_BOUND = CHANNELS;
  logic poll_records = 1'b0;
  logic command_is_fuse = 1'b0;
  int poll_count = 0;
  logic rec_read_open = 1'b0;
  int rec_read_cycles = 0;
  read_phase_e rec_read_phase;
  logic rec_read_tracked = 1'b0;
  int rec_reads[3] = '{0, 0, 0};
  int rec_wait_max[3] = '{0, 0, 0};

  // Port timing of the load, the commands and the fuse requests
  int load_cycles = 0;
  logic load_open = 1'b0;
  int command_cycle = 0;
  int done_cycle = -1;
  int req_cycles = 0;
  int last_req_cycles = 0;
  int req_gap = 0;
  int done_after_req = -1;

  // Models
  logic [L-1:0] chain[CHANNELS];
  logic [L-1:0] active[CHANNELS];
  int stuck_chain_ch = -1;
  int stuck_chain_pos = 0;
  logic [FUSE_DW-1:0] fuse_mem[FUSE_WORDS];
  int fuse_stuck_addr = -1;
  logic fuse_dead = 1'b0;
  int fuse_dead_after = -1;
  logic fuse_fixed = 1'b0;
  int fuse_slow = 0;
  logic fuse_toggle = 1'b0;
  int fuse_cut = 0;
  int fuse_writes = 0;
  int fuse_reads = 0;
  int shift_count = 0;
  int update_count = 0;
  bank_alloc_t alloc_tab[CHANNELS][BANKS];
  rep_rec_t ref_rec[CHANNELS][BANKS][SPARES];
  rep_rec_t ref_fused[CHANNELS][BANKS][SPARES];
  logic [FUSE_DW-1:0] ref_damaged[CHANNELS][BANKS][SPARES];

  always #(CLK_HALF) clk = !clk;

  aq_repair dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_cfg       (cfg),
      .i_soft      (soft_cmd),
      .i_fuse      (fuse),
      .i_test_start(test_start),
      .o_busy      (busy),
      .o_done      (done),
      .o_err       (err),
      .o_loading   (loading),
      .i_verdict   (verdict),
      .o_alloc_bank(alloc_bank),
      .i_alloc     (alloc),
      .o_used      (used),
      .o_rep_shift (rep_shift),
      .o_rep_update(rep_update),
      .o_rep_sdo   (rep_sdo),
      .i_rep_sdi   (rep_sdi),
      .o_fuse_req  (fuse_req),
      .i_fuse_ack  (fuse_ack),
      .o_fuse_write(fuse_write),
      .o_fuse_addr (fuse_addr),
      .o_fuse_wdata(fuse_wdata),
      .i_fuse_rdata(fuse_rdata),
      .i_rbus      (rbus_req),
      .o_rbus      (rbus_rsp)
  );

  // Analyzer allocation, registered for the bank of the previous cycle
  always @(posedge clk) begin
    for (int c = 0; c < CHANNELS; c++) alloc[c] <= alloc_tab[c][alloc_bank];
  end

  // Soft-repair chains
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      rep_sdi[c] = chain[c][L-1];
    end
  end

  always @(posedge clk) begin
    if (rep_shift && rep_update) begin
      failed++;
      $display("FAIL %0t: shift and update together", $time);
    end
    if (rep_shift) begin
      shift_count++;
      for (int c = 0; c < CHANNELS; c++) begin
        logic [L-1:0] next;
        next = {chain[c][L-2:0], rep_sdo[c]};
        if (c == stuck_chain_ch) next[stuck_chain_pos] = 1'b0;
        chain[c] <= next;
      end
    end
    if (rep_update) begin
      update_count++;
      for (int c = 0; c < CHANNELS; c++) active[c] <= chain[c];
    end
  end

  // Fuse macro: four-phase handshake, bits only go from 0 to 1
  initial begin
    forever begin
      @(posedge clk);
      if (fuse_dead_after >= 0 && fuse_reads >= fuse_dead_after) fuse_dead = 1'b1;
      if (fuse_toggle) begin
        fuse_ack <= !fuse_ack;
      end else if (!fuse_req) begin
        fuse_ack <= 1'b0;
      end else if (!fuse_ack && !fuse_dead) begin
        logic write;
        logic [FUSE_AW-1:0] addr;
        logic [FUSE_DW-1:0] wdata;
        write = fuse_write;
        addr  = fuse_addr;
        wdata = fuse_wdata;
        repeat (fuse_slow != 0 ? fuse_slow : (fuse_fixed ? 2 : $urandom_range(
            0, 3
        )))
        @(posedge clk);
        // A request cut off by a reset is still finished, as a slow macro would
        if (!fuse_req) fuse_cut++;
        if (write) begin
          if (fuse_req) fuse_writes++;
          fuse_mem[addr] = fuse_mem[addr] | wdata;
        end else begin
          if (fuse_req) fuse_reads++;
          fuse_rdata <= fuse_mem[addr];
          if (int'(addr) == fuse_stuck_addr) fuse_rdata <= fuse_mem[addr] & ~32'h4_0000;
        end
        fuse_ack <= 1'b1;
        while (fuse_req) @(posedge clk);
        repeat (fuse_fixed ? 0 : $urandom_range(0, 2)) @(posedge clk);
        fuse_ack <= 1'b0;
      end
    end
  end

  // Count the load, the command and the fuse request cycles
  always @(posedge clk) begin
    if (!rst_n) begin
      load_cycles = 0;
      load_open   = 1'b1;
    end else if (load_open) begin
      if (loading) load_cycles++;
      else load_open = 1'b0;
    end
    if (rst_n && (fuse || soft_cmd)) command_cycle = 0;
    else command_cycle++;
    if (done) done_cycle = command_cycle;
    if (fuse_req) begin
      req_cycles++;
    end else if (req_cycles != 0) begin
      last_req_cycles = req_cycles;
      req_cycles = 0;
    end
    req_gap = fuse_req ? 0 : req_gap + 1;
    if (done) done_after_req = req_gap;
  end

  // LOADING cycles of a load with a and r the same for every word
  function automatic int load_length(input int a, input int r);
    int words;
    words = CHANNELS * BANKS * SPARES;
    return 1025 + (words - 1) * (a + r + 2) + a + 1 + 2 * BANKS * SPARES * (CHANNELS + 20) + 8;
  endfunction

  task automatic check(input string what, input logic ok);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t: %s", $time, what);
    end
  endtask

  // Register window master
  task automatic win(input logic write, input logic [7:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, output logic rsp_err);
    @(negedge clk);
    rbus_req.valid = 1'b1;
    rbus_req.write = write;
    rbus_req.addr  = addr;
    rbus_req.wdata = wdata;
    @(posedge clk);
    while (!rbus_rsp.ready) @(posedge clk);
    rdata   = rbus_rsp.rdata;
    rsp_err = rbus_rsp.err;
    #1;
    rbus_req.valid = 1'b0;
  endtask

  // Measure the record RAM wait of every REP_REC_DATA read. A read with the RAM free sees
  // ready on its fourth cycle, so the wait is the count of cycles before ready less three.
  always @(posedge clk) begin
    if (rst_n && rbus_req.valid && !rbus_req.write && (rbus_req.addr == 8'h08)) begin
      if (!rec_read_open) begin
        rec_read_open = 1'b1;
        rec_read_cycles = 0;
        rec_read_tracked = loading || busy;
        rec_read_phase = loading ? PHASE_LOAD : (command_is_fuse ? PHASE_FUSE : PHASE_SOFT);
      end
      if (!rbus_rsp.ready) begin
        rec_read_cycles++;
      end else begin
        rec_read_open = 1'b0;
        if (rec_read_tracked) begin
          rec_reads[rec_read_phase]++;
          if (rec_read_cycles - 3 > rec_wait_max[rec_read_phase])
            rec_wait_max[rec_read_phase] = rec_read_cycles - 3;
          if (rec_read_cycles - 3 > int'(REC_WAIT_BOUND)) begin
            failed++;
            $display("FAIL %0t: REP_REC_DATA waited %0d cycles for the record RAM, bound %0d",
                     $time, rec_read_cycles - 3, REC_WAIT_BOUND);
          end
        end
      end
    end else begin
      rec_read_open = 1'b0;
    end
  end

  // Read REP_REC_DATA back to back with a varying gap until stopped
  task automatic poll_record_data();
    logic [31:0] value;
    logic rsp_err;
    while (poll_records) begin
      win(1'b0, 8'h08, 0, value, rsp_err);
      if (rsp_err) begin
        failed++;
        $display("FAIL %0t: REP_REC_DATA read ended with an error", $time);
      end
      poll_count++;
      repeat (poll_count % 5) @(negedge clk);
    end
  endtask

  function automatic logic [31:0] rec_bits(input rep_rec_t rec);
    return 32'(rec);
  endfunction

  // A damaged fuse word holds its spare without a record
  function automatic logic spare_used(input int c, input int b, input int s);
    return ref_rec[c][b][s].valid || (ref_damaged[c][b][s] != '0);
  endfunction

  // Banks whose spares in use differ from the reference records
  function automatic int used_mismatches();
    int bad;
    bad = 0;
    for (int c = 0; c < CHANNELS; c++)
    for (int b = 0; b < BANKS; b++) begin
      int rows;
      int cols;
      rows = 0;
      cols = 0;
      for (int s = 0; s < SPARES; s++) begin
        if (spare_used(c, b, s) && s < SPARE_ROWS) rows++;
        if (spare_used(c, b, s) && s >= SPARE_ROWS) cols++;
      end
      if (int'(used[c][b].rows) != rows || int'(used[c][b].cols) != cols) bad++;
    end
    return bad;
  endfunction

  // REP_REC_DATA: the record, with the damaged flag in bit 19
  function automatic logic [31:0] window_bits(input int c, input int b, input int s);
    return rec_bits(ref_rec[c][b][s]) | (32'(ref_damaged[c][b][s] != '0) << 19);
  endfunction

  // Reference merge written from the merge rules
  function automatic rep_err_e ref_merge(input int c, input int b);
    bank_alloc_t a;
    a = alloc_tab[c][b];
    for (int i = 0; i < int'(a.rows) + int'(a.cols); i++) begin
      logic is_col;
      logic [ROW_W-1:0] addr;
      int lo;
      int hi;
      int slot;
      is_col = (i >= int'(a.rows));
      addr = is_col ? ROW_W'(a.col_addr[i-int'(a.rows)]) : a.row_addr[i];
      lo = is_col ? SPARE_ROWS : 0;
      hi = is_col ? SPARES : SPARE_ROWS;
      for (int s = lo; s < hi; s++) begin
        if (ref_rec[c][b][s].valid && !ref_rec[c][b][s].retired && ref_rec[c][b][s].addr == addr)
          ref_rec[c][b][s].retired = 1'b1;
      end
      slot = -1;
      for (int s = hi - 1; s >= lo; s--)
      if (!ref_rec[c][b][s].valid && ref_damaged[c][b][s] == '0) slot = s;
      if (slot < 0) return REP_NO_SPARE;
      ref_rec[c][b][slot] = '{valid: 1'b1, retired: 1'b0, addr: addr};
    end
    return REP_OK;
  endfunction

  task automatic run_command(input logic is_fuse, input rep_err_e expected, input string what);
    int   cycles;
    logic ended;
    @(negedge clk);
    command_is_fuse = is_fuse;
    if (is_fuse) fuse = 1'b1;
    else soft_cmd = 1'b1;
    @(negedge clk);
    fuse = 1'b0;
    soft_cmd = 1'b0;
    check({what, ": busy after the command"}, busy);
    cycles = 0;
    ended = 1'b0;
    poll_records = 1'b1;
    fork
      begin
        while (!done && cycles < 200000) begin
          @(negedge clk);
          cycles++;
        end
        ended = done;
        poll_records = 1'b0;
      end
      poll_record_data();
    join
    check({what, ": command ends"}, ended);
    check($sformatf("%s: result %s (seen %s)", what, expected.name(), err.name()), err == expected);
    @(negedge clk);
    check({what, ": idle after done"}, !busy);
    $display("  %s: %s after %0d cycles", what, err.name(), cycles);
  endtask

  // Pick the lowest or highest bank of a channel with a free row spare, in the records as they are
  function automatic int row_spare_bank(input int c, input bit highest);
    for (int i = 0; i < BANKS; i++) begin
      int b;
      b = highest ? BANKS - 1 - i : i;
      for (int s = 0; s < SPARE_ROWS; s++) begin
        if (!ref_rec[c][b][s].valid && ref_damaged[c][b][s] == '0) return b;
      end
    end
    return 0;
  endfunction

  task automatic new_test();
    @(negedge clk);
    test_start = 1'b1;
    @(negedge clk);
    test_start = 1'b0;
  endtask

  task automatic set_all_verdicts(input verdict_e v, input logic complete);
    for (int c = 0; c < CHANNELS; c++)
      for (int b = 0; b < BANKS; b++) begin
        verdict[c][b].complete = complete;
        verdict[c][b].verdict  = v;
      end
  endtask

  task automatic clear_alloc();
    for (int c = 0; c < CHANNELS; c++) for (int b = 0; b < BANKS; b++) alloc_tab[c][b] = '0;
  endtask

  task automatic random_alloc(input int max_rows, input int max_cols);
    clear_alloc();
    for (int c = 0; c < CHANNELS; c++)
      for (int b = 0; b < BANKS; b++) begin
        alloc_tab[c][b].rows = SPARE_ROW_CNT_W'($urandom_range(0, max_rows));
        alloc_tab[c][b].cols = SPARE_COL_CNT_W'($urandom_range(0, max_cols));
        for (int i = 0; i < SPARE_ROWS; i++) alloc_tab[c][b].row_addr[i] = ROW_W'($urandom);
        for (int i = 0; i < SPARE_COLS; i++) alloc_tab[c][b].col_addr[i] = COL_W'($urandom);
      end
  endtask

  task automatic check_records(input string what);
    int bad;
    logic [31:0] value;
    logic rsp_err;
    bad = 0;
    // Chains hold exactly the reference records
    for (int c = 0; c < CHANNELS; c++)
      for (int b = 0; b < BANKS; b++)
        for (int s = 0; s < SPARES; s++) begin
          if (active[c][(b*SPARES+s)*REP_REC_W+:REP_REC_W] !== ref_rec[c][b][s]) begin
            if (bad < 5)
              $display(
                  "  chain %0d bank %0d spare %0d: expected %05x seen %05x",
                  c,
                  b,
                  s,
                  ref_rec[c][b][s],
                  active[c][(b*SPARES+s)*REP_REC_W+:REP_REC_W]
              );
            bad++;
          end
        end
    check({what, ": active chain settings"}, bad == 0);
    check({what, ": spares in use"}, used_mismatches() == 0);
    // Spot-check records through the window
    bad = 0;
    for (int n = 0; n < 12; n++) begin
      int c;
      int b;
      int s;
      c = $urandom_range(0, CHANNELS - 1);
      b = $urandom_range(0, BANKS - 1);
      s = $urandom_range(0, SPARES - 1);
      win(1'b1, 8'h04, 32'(s) | (32'(b) << 8) | (32'(c) << 16), value, rsp_err);
      win(1'b0, 8'h08, 0, value, rsp_err);
      if (rsp_err || value != window_bits(c, b, s)) bad++;
      win(1'b0, 8'h0C, 0, value, rsp_err);
      if (value != (32'(used[c][b].rows) | (32'(used[c][b].cols) << 8))) bad++;
    end
    check({what, ": records through the window"}, bad == 0);
  endtask

  task automatic check_single_responder(input string what);
    int bad;
    bad = 0;
    for (int c = 0; c < CHANNELS; c++)
      for (int b = 0; b < BANKS; b++)
        for (int s = 0; s < SPARES; s++)
          for (int t = s + 1; t < SPARES; t++) begin
            if (((s < SPARE_ROWS) == (t < SPARE_ROWS)) && active[c][(b*SPARES+s)*REP_REC_W+18] &&
          !active[c][(b*SPARES+s)*REP_REC_W+17] && active[c][(b*SPARES+t)*REP_REC_W+18] &&
          !active[c][(b*SPARES+t)*REP_REC_W+17] &&
          active[c][(b*SPARES+s)*REP_REC_W+:ROW_W] == active[c][(b*SPARES+t)*REP_REC_W+:ROW_W])
              bad++;
          end
    check({what, ": one responding spare per address"}, bad == 0);
  endtask

  // Words a fuse command must write and read, from the reference
  function automatic int new_words();
    int words;
    words = 0;
    for (int c = 0; c < CHANNELS; c++)
    for (int b = 0; b < BANKS; b++)
    for (int s = 0; s < SPARES; s++)
    if (ref_rec[c][b][s].valid && ref_rec[c][b][s] != ref_fused[c][b][s]) words++;
    return words;
  endfunction

  function automatic int record_words();
    int words;
    words = 0;
    for (int c = 0; c < CHANNELS; c++)
    for (int b = 0; b < BANKS; b++)
    for (int s = 0; s < SPARES; s++) if (ref_rec[c][b][s].valid) words++;
    return words;
  endfunction

  // Run a fuse command and check the words it wrote and read
  task automatic run_fuse(input rep_err_e expected, input string what);
    int writes;
    int reads;
    int expect_writes;
    int expect_reads;
    logic [31:0] value;
    logic rsp_err;
    writes = fuse_writes;
    reads = fuse_reads;
    expect_writes = new_words();
    expect_reads = record_words();
    run_command(1'b1, expected, what);
    if (expected == REP_OK || expected == REP_FUSE_MISMATCH) begin
      check($sformatf("%s: %0d words written (seen %0d)", what, expect_writes, fuse_writes - writes
            ), fuse_writes - writes == expect_writes);
      check($sformatf("%s: %0d words read back (seen %0d)", what, expect_reads, fuse_reads - reads),
            fuse_reads - reads == expect_reads);
      win(1'b0, 8'h10, 0, value, rsp_err);
      check($sformatf("%s: REP_FUSE_WORDS %0d (seen %0d)", what, expect_writes, value),
            value == expect_writes);
      for (int c = 0; c < CHANNELS; c++)
      for (int b = 0; b < BANKS; b++)
      for (int s = 0; s < SPARES; s++)
      if (ref_rec[c][b][s].valid) ref_fused[c][b][s] = ref_rec[c][b][s];
    end
  endtask

  task automatic check_fuses(input string what);
    int bad;
    bad = 0;
    for (int c = 0; c < CHANNELS; c++)
      for (int b = 0; b < BANKS; b++)
        for (int s = 0; s < SPARES; s++) begin
          int a;
          a = (c << (BANK_W + 4)) | (b << 4) | s;
          if (fuse_mem[a] != (ref_damaged[c][b][s] | rec_bits(ref_rec[c][b][s]))) bad++;
        end
    check({what, ": fuse words hold the records"}, bad == 0);
  endtask

  // Reset the interface and wait for the fuse records to load
  task automatic reset_and_load(input rep_err_e expected, input string what);
    int cycles;
    int reads;
    int shifts;
    int updates;
    logic [31:0] value;
    logic rsp_err;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    reads   = fuse_reads;
    shifts  = shift_count;
    updates = update_count;
    rst_n   = 1'b1;
    @(negedge clk);
    check({what, ": loading after reset"}, loading && !busy);
    win(1'b0, 8'h00, 0, value, rsp_err);
    check($sformatf("%s: REP_STATUS %08x shows LOADING and BUSY", what, value),
          value[28] && value[4] && !value[5]);
    // A command pulse is not taken while loading
    @(negedge clk);
    soft_cmd = 1'b1;
    @(negedge clk);
    soft_cmd = 1'b0;
    cycles = 0;
    poll_records = 1'b1;
    fork
      begin
        while (loading && cycles < 400000) begin
          @(negedge clk);
          check({what, ": no command while loading"}, !busy && !done);
          cycles++;
        end
        poll_records = 1'b0;
      end
      poll_record_data();
    join
    check({what, ": load ends"}, !loading);
    check($sformatf("%s: load result %s (seen %s)", what, expected.name(), err.name()),
          err == expected);
    $display("  %s: %s after %0d cycles, %0d reads", what, err.name(), cycles, fuse_reads - reads);
    win(1'b0, 8'h00, 0, value, rsp_err);
    check($sformatf("%s: REP_STATUS %08x done, not loading", what, value),
          value[5] && !value[4] && !value[28] && value[3:0] == 4'(expected) &&
          value[29] == (expected == REP_FUSE_TIMEOUT));
    if (expected == REP_OK) begin
      check($sformatf("%s: every fuse word read (seen %0d)", what, fuse_reads - reads),
            fuse_reads - reads == CHANNELS * BANKS * SPARES);
    end
    check($sformatf("%s: two chain passes (seen %0d shifts)", what, shift_count - shifts),
          shift_count - shifts == 2 * L);
    check({what, ": one chain update"}, update_count - updates == 1);
  endtask

  // Reference records after a reset: every valid fuse word with nothing blown above the record
  task automatic records_from_fuses();
    for (int c = 0; c < CHANNELS; c++)
      for (int b = 0; b < BANKS; b++)
        for (int s = 0; s < SPARES; s++) begin
          int a;
          a = (c << (BANK_W + 4)) | (b << 4) | s;
          if (fuse_mem[a][18] && fuse_mem[a][31:REP_REC_W] == '0) begin
            ref_rec[c][b][s] = rep_rec_t'(fuse_mem[a][REP_REC_W-1:0]);
            ref_damaged[c][b][s] = '0;
          end else begin
            ref_rec[c][b][s] = '0;
            ref_damaged[c][b][s] = fuse_mem[a];
          end
          ref_fused[c][b][s] = ref_rec[c][b][s];
        end
  endtask

  initial begin
    repeat (2) #(2_000_000_000);
    $display("FAIL: watchdog");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1);
  end

  initial begin
    logic [31:0] value;
    logic rsp_err;
    int shifts;
    int updates;
    int writes;
    int reads;
    void'($urandom(32'd11));
    cfg = '0;
    cfg.chan_enable = '1;
    cfg.banks_m1 = BANK_W'(BANKS - 1);
    cfg.fuse_timeout = 16'd64;
    for (int c = 0; c < CHANNELS; c++) begin
      chain[c]  = '0;
      active[c] = '0;
      for (int b = 0; b < BANKS; b++)
      for (int s = 0; s < SPARES; s++) begin
        ref_rec[c][b][s]     = '0;
        ref_fused[c][b][s]   = '0;
        ref_damaged[c][b][s] = '0;
      end
    end
    for (int a = 0; a < FUSE_WORDS; a++) fuse_mem[a] = '0;
    clear_alloc();
    set_all_verdicts(VERDICT_REPAIRABLE, 1'b1);

    $display("test: a blank part loads empty records at reset");
    active[0]  = '1;
    fuse_fixed = 1'b1;
    reset_and_load(REP_OK, "blank load");
    fuse_fixed = 1'b0;
    check_records("blank load");

    // Check the length of the load, the model answering with a = 4 and r = 2
    check($sformatf("blank load: LOADING for %0d cycles (seen %0d)", load_length(4, 2), load_cycles
          ), load_cycles == load_length(4, 2));

    $display("test: first soft repair loads and verifies the chains");
    new_test();
    random_alloc(3, 2);
    for (int c = 0; c < CHANNELS; c++) for (int b = 0; b < BANKS; b++) void'(ref_merge(c, b));
    shifts  = shift_count;
    updates = update_count;
    run_command(1'b0, REP_OK, "soft repair");
    check($sformatf("two passes of %0d shifts (seen %0d)", L, shift_count - shifts),
          shift_count - shifts == 2 * L);
    check("one update", update_count - updates == 1);
    check_records("first soft repair");
    win(1'b0, 8'h00, 0, value, rsp_err);
    check("REP_STATUS done and merged", value == 32'h0A0);

    $display("test: a repeated soft repair does not merge again");
    run_command(1'b0, REP_OK, "repeated soft repair");
    check_records("repeated soft repair");

    $display("test: an allocation is merged only once");
    cfg.chan_enable = '0;
    cfg.chan_enable[1] = 1'b1;
    new_test();
    // Leave channel 1 with nothing new, so that no spare is used and the
    // later cases draw the same random maps
    for (int b = 0; b < BANKS; b++) alloc_tab[1][b] = '0;
    cfg.chan_enable = '1;
    run_command(1'b0, REP_OK, "soft repair after a test of channel 1 alone");
    check_records("merged once");
    win(1'b0, 8'h00, 0, value, rsp_err);
    check("REP_STATUS done and merged after the second merge", value == 32'h0A0);

    $display("test: a new allocation on a repaired address retires the old spare");
    new_test();
    clear_alloc();
    for (int c = 0; c < CHANNELS; c++) begin
      int b;
      b = (c * 5) % BANKS;
      for (int s = 0; s < SPARE_ROWS; s++) begin
        if (ref_rec[c][b][s].valid) begin
          alloc_tab[c][b].rows = 1;
          alloc_tab[c][b].row_addr[0] = ref_rec[c][b][s].addr;
          break;
        end
      end
      for (int s = SPARE_ROWS; s < SPARES; s++) begin
        if (ref_rec[c][b][s].valid) begin
          alloc_tab[c][b].cols = 1;
          alloc_tab[c][b].col_addr[0] = COL_W'(ref_rec[c][b][s].addr);
          break;
        end
      end
      alloc_tab[c][(b+1)%BANKS].rows = 2;
      alloc_tab[c][(b+1)%BANKS].row_addr[0] = ROW_W'($urandom);
      alloc_tab[c][(b+1)%BANKS].row_addr[1] = ROW_W'($urandom);
    end
    for (int c = 0; c < CHANNELS; c++) for (int b = 0; b < BANKS; b++) void'(ref_merge(c, b));
    run_command(1'b0, REP_OK, "replacement soft repair");
    check_records("replacement");
    check_single_responder("replacement");

    $display("test: unrepairable banks are skipped, disabled channels ignored");
    new_test();
    random_alloc(1, 1);
    verdict[1][2].verdict = VERDICT_UNREPAIRABLE;
    verdict[CHANNELS-1][0].complete = 1'b0;
    cfg.chan_enable[CHANNELS-1] = 1'b0;
    for (int c = 0; c < CHANNELS; c++)
    for (int b = 0; b < BANKS; b++)
    if (!(c == 1 && b == 2) && c != CHANNELS - 1) void'(ref_merge(c, b));
    run_command(1'b0, REP_UNREPAIRABLE, "soft repair with an unrepairable bank");
    check_records("unrepairable skipped");
    win(1'b0, 8'h00, 0, value, rsp_err);
    check("REP_STATUS names channel 1 bank 2", value[23:8] == 16'h0201);
    cfg.chan_enable = '1;
    set_all_verdicts(VERDICT_REPAIRABLE, 1'b1);

    $display("test: soft repair refused while a verdict is not complete");
    new_test();
    random_alloc(2, 0);
    verdict[2][BANKS-1].complete = 1'b0;
    shifts = shift_count;
    run_command(1'b0, REP_NOT_COMPLETE, "soft repair, not complete");
    check("no shift when refused", shift_count == shifts);
    check_records("refused soft repair");
    win(1'b0, 8'h00, 0, value, rsp_err);
    check("REP_STATUS names channel 2", value[15:8] == 8'd2 && value[23:16] == 8'(BANKS - 1));
    verdict[2][BANKS-1].verdict  = VERDICT_ANALYZING;
    verdict[2][BANKS-1].complete = 1'b1;
    run_command(1'b0, REP_NOT_COMPLETE, "soft repair, still analyzing");
    cfg.banks_m1 = BANK_W'(BANKS - 2);
    $display("test: banks above banks_m1 are not checked");
    for (int c = 0; c < CHANNELS; c++) for (int b = 0; b < BANKS - 1; b++) void'(ref_merge(c, b));
    run_command(1'b0, REP_OK, "soft repair below banks_m1");
    check_records("banks_m1");
    cfg.banks_m1 = BANK_W'(BANKS - 1);
    set_all_verdicts(VERDICT_REPAIRABLE, 1'b1);

    // Expect the next command to merge the bank that banks_m1 left out
    for (int c = 0; c < CHANNELS; c++) void'(ref_merge(c, BANKS - 1));

    $display("test: chain readback mismatch");
    stuck_chain_ch  = (CHANNELS > 2) ? 2 : 1;
    stuck_chain_pos = 0;
    run_command(1'b0, REP_CHAIN_MISMATCH, "soft repair, broken chain");
    win(1'b0, 8'h00, 0, value, rsp_err);
    check("mismatch names the channel", value[15:8] == 8'(stuck_chain_ch));
    stuck_chain_ch = -1;
    run_command(1'b0, REP_OK, "soft repair on the mended chain");
    check_records("mended chain");

    $display("test: no free spare");
    new_test();
    clear_alloc();
    alloc_tab[0][3].rows = SPARE_ROW_CNT_W'(SPARE_ROWS);
    for (int i = 0; i < SPARE_ROWS; i++) alloc_tab[0][3].row_addr[i] = ROW_W'(1000 + i);
    shifts = shift_count;
    run_command(1'b0, REP_NO_SPARE, "soft repair without a spare");
    check("no shift after no spare", shift_count == shifts);
    win(1'b0, 8'h00, 0, value, rsp_err);
    check("no spare names channel 0 bank 3", value[23:8] == 16'h0300);
    // The bank without a spare keeps its records
    check_records("no free spare");

    $display("test: fuse programming refused");
    new_test();
    clear_alloc();
    set_all_verdicts(VERDICT_REPAIRABLE, 1'b1);
    verdict[0][1].complete = 1'b0;
    writes = fuse_writes;
    reads = fuse_reads;
    run_command(1'b1, REP_NOT_COMPLETE, "fuse, not complete");
    verdict[0][1].complete = 1'b1;
    verdict[CHANNELS-1][BANKS-1].verdict = VERDICT_UNREPAIRABLE;
    run_command(1'b1, REP_UNREPAIRABLE, "fuse, unrepairable");
    verdict[CHANNELS-1][BANKS-1].verdict = VERDICT_ANALYZING;
    run_command(1'b1, REP_NOT_COMPLETE, "fuse, analyzing but marked complete");
    check("no fuse access when refused", fuse_writes == writes && fuse_reads == reads);
    win(1'b0, 8'h10, 0, value, rsp_err);
    check("REP_FUSE_WORDS 0 when refused", value == 0);
    set_all_verdicts(VERDICT_REPAIRABLE, 1'b1);

    $display("test: fuse programming with readback");
    for (int c = 0; c < CHANNELS; c++) void'(ref_merge(c, 0));
    run_fuse(REP_OK, "fuse program");
    check_fuses("fuse program");

    $display("test: a second fuse command writes nothing and reads every record");
    fuse_fixed = 1'b1;
    run_fuse(REP_OK, "fuse again");
    fuse_fixed = 1'b0;

    // Check the end of the command, each read back taking 3 + a cycles with a = 4
    begin
      int expect_done;
      expect_done = CHANNELS + 3 + 28 * CHANNELS * BANKS + record_words() * (3 + 4);
      check($sformatf("fuse again: o_done in cycle %0d (seen %0d)", expect_done, done_cycle),
            done_cycle == expect_done);
    end

    $display("test: a retired spare is programmed again");
    new_test();
    clear_alloc();
    for (int s = 0; s < SPARE_ROWS; s++) begin
      if (ref_rec[1][1][s].valid && !ref_rec[1][1][s].retired) begin
        alloc_tab[1][1].rows = 1;
        alloc_tab[1][1].row_addr[0] = ref_rec[1][1][s].addr;
        break;
      end
    end
    void'(ref_merge(1, 1));
    run_fuse(REP_OK, "fuse after a retire");
    check_fuses("fuse after a retire");

    $display("test: fuse readback mismatch and timeout");
    begin
      int c;
      c = 0;
      for (int s = 0; s < SPARES; s++) begin
        if (ref_rec[c][0][s].valid) begin
          fuse_stuck_addr = s;
          break;
        end
      end
    end
    run_fuse(REP_FUSE_MISMATCH, "fuse with a bad word");
    win(1'b0, 8'h00, 0, value, rsp_err);
    check("REP_STATUS keeps the mismatch", value[3:0] == 4'(REP_FUSE_MISMATCH) && value[6]);
    new_test();
    win(1'b0, 8'h00, 0, value, rsp_err);
    check("a new test does not clear the mismatch", value[3:0] == 4'(REP_FUSE_MISMATCH));
    fuse_stuck_addr = -1;
    new_test();
    clear_alloc();
    alloc_tab[2%CHANNELS][2].cols = 1;
    alloc_tab[2%CHANNELS][2].col_addr[0] = COL_W'(33);
    void'(ref_merge(2 % CHANNELS, 2));
    fuse_dead = 1'b1;
    writes = fuse_writes;
    run_command(1'b1, REP_FUSE_TIMEOUT, "fuse with no acknowledge");
    check("request dropped after the timeout", !fuse_req);
    check("nothing written before the timeout", fuse_writes == writes);
    repeat (100) @(negedge clk);
    check("REP_FUSE_TIMEOUT held", err == REP_FUSE_TIMEOUT && !busy);
    fuse_dead = 1'b0;
    cfg.fuse_timeout = 16'd16;
    run_fuse(REP_OK, "fuse after the timeout");
    check_fuses("fuse after the timeout");

    $display("test: an acknowledge one edge before, at and one edge after the FUSE_TIMEOUT limit");
    for (int late = -1; late <= 1; late++) begin
      int c;
      int b;
      int limit;
      int expect_req;
      string what;
      what = late < 0 ? "acknowledge one edge early" :
          late == 0 ? "acknowledge at the limit" : "acknowledge one edge late";
      limit = int'(cfg.fuse_timeout);
      c = 1 % CHANNELS;
      new_test();
      clear_alloc();
      b = row_spare_bank(c, 1'b0);
      alloc_tab[c][b].rows = 1;
      alloc_tab[c][b].row_addr[0] = ROW_W'(17'h0_2D11 + late);
      check({what, ": a row merges"}, ref_merge(c, b) == REP_OK);

      // Delay every answer so that the first edge with the acknowledge at 1 is E + limit + late
      fuse_slow  = limit - 2 + late;
      expect_req = limit + 1 + (late < 0 ? late : 0);
      if (late <= 0) begin
        run_fuse(REP_OK, what);
        check_fuses(what);
      end else begin
        run_command(1'b1, REP_FUSE_TIMEOUT, what);
        check($sformatf("%s: o_done 2 cycles after the request (seen %0d)", what, done_after_req),
              done_after_req == 2);
      end
      check($sformatf("%s: request 1 for %0d cycles (seen %0d)", what, expect_req, last_req_cycles),
            last_req_cycles == expect_req);

      // Program the timed-out record with a prompt macro
      fuse_slow = 0;
      if (late > 0) begin
        run_fuse(REP_OK, {what, ", then in time"});
        check_fuses({what, ", then in time"});
      end
    end

    $display("test: window errors");
    win(1'b1, 8'h00, 32'h1, value, rsp_err);
    check("write to REP_STATUS errors", rsp_err);
    win(1'b0, 8'h40, 0, value, rsp_err);
    check("unmapped offset errors", rsp_err);
    win(1'b1, 8'h04, 32'h0000_000C, value, rsp_err);
    win(1'b0, 8'h08, 0, value, rsp_err);
    check("spare 12 reads 0", !rsp_err && value == 0);

    $display("test: records come back from the fuses at reset, retired ones retired");
    cfg.fuse_timeout = 16'd64;
    records_from_fuses();
    for (int c = 0; c < CHANNELS; c++) active[c] = ~active[c];
    reset_and_load(REP_OK, "load of programmed fuses");
    check_records("load of programmed fuses");
    check_single_responder("load of programmed fuses");
    win(1'b0, 8'h10, 0, value, rsp_err);
    check("REP_FUSE_WORDS cleared by reset", value == 0);

    $display("test: more records onto a part that has some");
    new_test();
    clear_alloc();
    for (int c = 0; c < CHANNELS; c++) begin
      // Replace a live row record, and add a row and a column elsewhere
      for (int s = 0; s < SPARE_ROWS; s++) begin
        if (ref_rec[c][1][s].valid && !ref_rec[c][1][s].retired) begin
          alloc_tab[c][1].rows = 1;
          alloc_tab[c][1].row_addr[0] = ref_rec[c][1][s].addr;
          break;
        end
      end
      alloc_tab[c][0].rows = 1;
      alloc_tab[c][0].row_addr[0] = ROW_W'($urandom);
      alloc_tab[c][0].cols = 1;
      alloc_tab[c][0].col_addr[0] = COL_W'($urandom);
    end
    // A retired address allocated again gets a new spare and retires nothing
    for (int s = 0; s < SPARE_ROWS; s++) begin
      if (ref_rec[1][1][s].valid && ref_rec[1][1][s].retired) begin
        alloc_tab[1][3].rows = 1;
        alloc_tab[1][3].row_addr[0] = ref_rec[1][1][s].addr;
        break;
      end
    end
    for (int c = 0; c < CHANNELS; c++) for (int b = 0; b < BANKS; b++) void'(ref_merge(c, b));
    run_fuse(REP_OK, "fuse onto programmed fuses");
    check_fuses("fuse onto programmed fuses");
    run_command(1'b0, REP_OK, "soft repair after the fuses");
    check_records("soft repair after the fuses");
    check_single_responder("soft repair after the fuses");
    records_from_fuses();
    reset_and_load(REP_OK, "second load");
    check_records("second load");

    $display("test: damaged fuse words are skipped, never loaded or programmed");
    begin
      int b;
      int damaged_row;
      int damaged_col;
      // Pick a bank of channel 0 with two free spares of each kind
      b = -1;
      for (int bank = 2; bank < BANKS; bank++) begin
        int free_rows;
        int free_cols;
        free_rows = 0;
        free_cols = 0;
        for (int s = 0; s < SPARES; s++) begin
          if (!ref_rec[0][bank][s].valid && s < SPARE_ROWS) free_rows++;
          if (!ref_rec[0][bank][s].valid && s >= SPARE_ROWS) free_cols++;
        end
        if (free_rows >= 2 && free_cols >= 2) b = bank;
      end
      check("a bank with two free spares of each kind", b >= 0);
      if (b < 0) b = BANKS - 1;
      damaged_row = -1;
      damaged_col = -1;
      for (int s = SPARE_ROWS - 1; s >= 0; s--) if (!ref_rec[0][b][s].valid) damaged_row = s;
      for (int s = SPARES - 1; s >= SPARE_ROWS; s--) if (!ref_rec[0][b][s].valid) damaged_col = s;
      // Address bits without valid, retired without valid, and a blown bit above the record
      fuse_mem[(b<<4)|damaged_row] = 32'h0000_1234;
      fuse_mem[(b<<4)|damaged_col] = 32'h0002_0000;
      if (fuse_mem[(1<<(BANK_W+4))|(2<<4)|(SPARES-1)] == '0)
        fuse_mem[(1<<(BANK_W+4))|(2<<4)|(SPARES-1)] = 32'h0100_0000;
      records_from_fuses();
      reset_and_load(REP_OK, "load with damaged words");
      check_records("load with damaged words");
      new_test();
      clear_alloc();
      alloc_tab[0][b].rows = 1;
      alloc_tab[0][b].row_addr[0] = ROW_W'(17'h1_5555);
      alloc_tab[0][b].cols = 1;
      alloc_tab[0][b].col_addr[0] = COL_W'(6'h2A);
      check("damaged words take no record", ref_merge(0, b) == REP_OK);
      run_fuse(REP_OK, "fuse around damaged words");
      check_fuses("fuse around damaged words");
      run_command(1'b0, REP_OK, "soft repair around damaged words");
      check_records("soft repair around damaged words");
      records_from_fuses();
      reset_and_load(REP_OK, "load after programming around damaged words");
      check_records("load after programming around damaged words");
    end

    $display("test: valid fuse words with bits above the record blown are damaged");
    begin
      int c;
      int b;
      int row_spare;
      int col_spare;
      int row_word;
      int col_word;
      int reads;
      c = CHANNELS - 1;

      // Pick a bank of the last channel with two free spares of each kind
      b = -1;
      for (int bank = BANKS - 1; bank >= 0; bank--) begin
        int free_rows;
        int free_cols;
        free_rows = 0;
        free_cols = 0;
        for (int s = 0; s < SPARES; s++) begin
          if (!spare_used(c, bank, s) && s < SPARE_ROWS) free_rows++;
          if (!spare_used(c, bank, s) && s >= SPARE_ROWS) free_cols++;
        end
        if (free_rows >= 2 && free_cols >= 2) b = bank;
      end
      check("a bank of the last channel with two free spares of each kind", b >= 0);
      if (b < 0) b = 0;
      row_spare = -1;
      col_spare = -1;
      for (int s = SPARE_ROWS - 1; s >= 0; s--) if (!spare_used(c, b, s)) row_spare = s;
      for (int s = SPARES - 1; s >= SPARE_ROWS; s--) if (!spare_used(c, b, s)) col_spare = s;
      row_word = (c << (BANK_W + 4)) | (b << 4) | row_spare;
      col_word = (c << (BANK_W + 4)) | (b << 4) | col_spare;

      // Valid row record with bit 31 blown, valid column record with bit 19 blown
      fuse_mem[row_word] = 32'h8004_0155;
      fuse_mem[col_word] = 32'h000C_002A;
      records_from_fuses();
      check("reference marks both words damaged",
            ref_damaged[c][b][row_spare] != '0 && ref_damaged[c][b][col_spare] != '0 &&
            !ref_rec[c][b][row_spare].valid && !ref_rec[c][b][col_spare].valid);
      reset_and_load(REP_OK, "load with bits above valid records");
      check_records("load with bits above valid records");
      win(1'b1, 8'h04, 32'(row_spare) | (32'(b) << 8) | (32'(c) << 16), value, rsp_err);
      win(1'b0, 8'h08, 0, value, rsp_err);
      check($sformatf("REP_REC_DATA of the row word shows damaged, no record (seen %08x)", value),
            !rsp_err && value == 32'h0008_0000);
      win(1'b1, 8'h04, 32'(col_spare) | (32'(b) << 8) | (32'(c) << 16), value, rsp_err);
      win(1'b0, 8'h08, 0, value, rsp_err);
      check($sformatf("REP_REC_DATA of the column word shows damaged, no record (seen %08x)", value
            ), !rsp_err && value == 32'h0008_0000);

      // The same addresses allocated again go to other spares
      new_test();
      clear_alloc();
      alloc_tab[c][b].rows = 1;
      alloc_tab[c][b].row_addr[0] = ROW_W'(17'h155);
      alloc_tab[c][b].cols = 1;
      alloc_tab[c][b].col_addr[0] = COL_W'(6'h2A);
      check("the merge skips the damaged spares", ref_merge(c, b) == REP_OK);
      check("the new records avoid the damaged spares",
            !ref_rec[c][b][row_spare].valid && !ref_rec[c][b][col_spare].valid);
      run_fuse(REP_OK, "fuse beside valid words with blown upper bits");
      check_fuses("fuse beside valid words with blown upper bits");
      check("the damaged words keep their bits",
            fuse_mem[row_word] == 32'h8004_0155 && fuse_mem[col_word] == 32'h000C_002A);

      // A second command writes nothing and reads back only the records
      new_test();
      clear_alloc();
      reads = fuse_reads;
      run_fuse(REP_OK, "second fuse beside valid words with blown upper bits");
      check("no read-back of a damaged word", fuse_reads - reads == record_words());
      records_from_fuses();
      reset_and_load(REP_OK, "reload with bits above valid records");
      check_records("reload with bits above valid records");
    end

    $display("test: a macro that stops answering during the load");
    fuse_dead_after = fuse_reads + 2 * SPARES + 3;
    for (int c = 0; c < CHANNELS; c++)
    for (int b = 0; b < BANKS; b++)
    for (int s = 0; s < SPARES; s++)
    if (c != 0 || b > 1) begin
      ref_rec[c][b][s] = '0;
      ref_damaged[c][b][s] = '0;
    end
    reset_and_load(REP_FUSE_TIMEOUT, "load with a dead macro");
    check("request dropped after the load timeout", !fuse_req);
    win(1'b0, 8'h00, 0, value, rsp_err);
    check("timeout names channel 0 bank 2 spare 3", value[27:8] == 20'h3_0200);
    check_records("load with a dead macro");
    fuse_dead = 1'b0;
    fuse_dead_after = -1;
    writes = fuse_writes;
    reads = fuse_reads;
    run_command(1'b1, REP_FUSE_TIMEOUT, "fuse after a failed load");
    check("no fuse access after a failed load", fuse_writes == writes && fuse_reads == reads);
    check("banks read before the timeout are kept", used_mismatches() == 0);
    new_test();
    clear_alloc();
    run_command(1'b0, REP_OK, "soft repair after a failed load");
    check_records("soft repair after a failed load");
    records_from_fuses();
    reset_and_load(REP_OK, "load with the macro back");
    check_records("load with the macro back");
    win(1'b0, 8'h00, 0, value, rsp_err);
    check("LOAD_FAIL cleared by reset", !value[29]);

    $display("test: an engine reset cuts off a slow fuse read");
    fuse_slow = 300;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    begin
      int cycles;
      cycles = 0;
      while (!(fuse_req && !fuse_write && fuse_mem[fuse_addr] != fuse_mem[0]) && cycles < 400000) begin
        @(negedge clk);
        cycles++;
      end
      check("a read of a word other than word 0 is cut off", fuse_req);
    end
    repeat (50) @(negedge clk);
    fuse_slow = 0;
    begin
      int cut;
      cut = fuse_cut;
      records_from_fuses();
      reset_and_load(REP_OK, "load after a cut-off read");
      check("the cut-off read was answered late", fuse_cut == cut + 1);
    end
    check_records("load after a cut-off read");

    $display("test: an acknowledge that keeps toggling after reset ends the load");
    records_from_fuses();
    begin
      int reads_before;
      reads_before = fuse_reads;
      fuse_toggle  = 1'b1;
      reset_and_load(REP_FUSE_TIMEOUT, "load with a toggling acknowledge");
      fuse_toggle = 1'b0;
      check("no fuse word read while the acknowledge toggles", fuse_reads == reads_before);
    end
    records_from_fuses();
    reset_and_load(REP_OK, "load after the toggling acknowledge");
    check_records("load after the toggling acknowledge");

    $display("test: a channel left out of one command is merged by the next");
    new_test();
    clear_alloc();
    set_all_verdicts(VERDICT_REPAIRABLE, 1'b1);
    for (int c = 0; c < CHANNELS; c++) begin
      alloc_tab[c][row_spare_bank(c, 1'b0)].rows = 1;
      alloc_tab[c][row_spare_bank(c, 1'b0)].row_addr[0] = ROW_W'(16'h2A51 + c);
    end
    cfg.chan_enable = '0;
    cfg.chan_enable[0] = 1'b1;
    check("channel 0 merges", ref_merge(0, row_spare_bank(0, 1'b0)) == REP_OK);
    run_command(1'b0, REP_OK, "soft repair of channel 0 alone");
    check_records("channel 0 alone");
    cfg.chan_enable = '1;
    for (int c = 1; c < CHANNELS; c++) begin
      check($sformatf("channel %0d merges", c), ref_merge(c, row_spare_bank(c, 1'b0)) == REP_OK);
    end
    run_fuse(REP_OK, "fuse program of the channels left out");
    check_fuses("channels left out");
    run_command(1'b0, REP_OK, "soft repair of the channels left out");
    check_records("channels left out");

    $display("test: a bank above banks_m1 is merged once banks_m1 covers it");
    new_test();
    clear_alloc();
    begin
      int top_bank;
      top_bank = row_spare_bank(0, 1'b1);
      check("a bank above bank 0 has a free row spare", top_bank > 0);
      alloc_tab[0][top_bank].rows = 1;
      alloc_tab[0][top_bank].row_addr[0] = ROW_W'(16'h1C37);
      cfg.banks_m1 = BANK_W'(top_bank - 1);
      run_command(1'b0, REP_OK, "soft repair below the new bank");
      check_records("below the new bank");
      cfg.banks_m1 = BANK_W'(BANKS - 1);
      check("the bank above merges", ref_merge(0, top_bank) == REP_OK);
      run_command(1'b0, REP_OK, "soft repair with the bank covered");
      check_records("bank covered");
    end

    $display("test: a repeated soft repair reports an unrepairable bank again");
    new_test();
    clear_alloc();
    verdict[CHANNELS-1][1].verdict = VERDICT_UNREPAIRABLE;
    verdict[1][BANKS-1].verdict = VERDICT_UNREPAIRABLE;
    run_command(1'b0, REP_UNREPAIRABLE, "soft repair with unrepairable banks");
    win(1'b0, 8'h00, 0, value, rsp_err);
    check("REP_STATUS names channel 1 of the last bank", value[23:8] == {8'(BANKS - 1), 8'd1});
    run_command(1'b0, REP_UNREPAIRABLE, "repeated soft repair with unrepairable banks");
    win(1'b0, 8'h00, 0, value, rsp_err);
    check("repeated REP_STATUS names the same bank", value[23:8] == {8'(BANKS - 1), 8'd1});
    check_records("unrepairable banks");
    set_all_verdicts(VERDICT_REPAIRABLE, 1'b1);

    $display("test: a test with ECC on keeps the pending flags, an unrepairable bank is refused");
    begin
      logic [CHANNELS*BANKS-1:0] pending;
      int dead_ch;
      int dead_bank;
      int bank_of[CHANNELS];

      // Run a bypass test with a new row in every channel and one unrepairable bank
      new_test();
      clear_alloc();
      set_all_verdicts(VERDICT_REPAIRABLE, 1'b1);
      for (int c = 0; c < CHANNELS; c++) begin
        bank_of[c] = row_spare_bank(c, 1'b0);
        alloc_tab[c][bank_of[c]].rows = 1;
        alloc_tab[c][bank_of[c]].row_addr[0] = ROW_W'(17'h0_3B00 + c);
      end
      dead_ch = CHANNELS - 1;
      dead_bank = bank_of[dead_ch];
      verdict[dead_ch][dead_bank].verdict = VERDICT_UNREPAIRABLE;

      // Start a test with ECC on, which leaves the analyzers as they are
      pending = dut.fresh_r;
      cfg.ecc_on = 1'b1;
      new_test();
      check("pending flags kept by a start with ECC on", dut.fresh_r == pending);

      // Refuse the fuse command on the bank of the bypass test
      writes = fuse_writes;
      reads  = fuse_reads;
      run_command(1'b1, REP_UNREPAIRABLE, "fuse after a test with ECC on");
      check("no fuse access when refused after a test with ECC on",
            fuse_writes == writes && fuse_reads == reads);
      win(1'b0, 8'h00, 0, value, rsp_err);
      check($sformatf("REP_STATUS %08x names the unrepairable bank, nothing merged", value),
            value[23:0] == {8'(dead_bank), 8'(dead_ch), 8'h63});
      check_records("fuse refused after a test with ECC on");

      // Merge the allocations of the bypass test once
      for (int c = 0; c < CHANNELS; c++) if (c != dead_ch) void'(ref_merge(c, bank_of[c]));
      run_command(1'b0, REP_UNREPAIRABLE, "soft repair after a test with ECC on");
      check_records("soft repair after a test with ECC on");
      win(1'b0, 8'h00, 0, value, rsp_err);
      check($sformatf("REP_STATUS %08x shows the merge and the unrepairable bank", value),
            value[23:0] == {8'(dead_bank), 8'(dead_ch), 8'hA3});

      // Merge nothing after a second test with ECC on
      pending = dut.fresh_r;
      new_test();
      check("pending flags kept by a second start with ECC on", dut.fresh_r == pending);
      run_command(1'b0, REP_UNREPAIRABLE, "repeated soft repair after a test with ECC on");
      check_records("repeated soft repair after a test with ECC on");
      win(1'b0, 8'h00, 0, value, rsp_err);
      check($sformatf("REP_STATUS %08x keeps MERGED through a test with ECC on", value),
            value[23:0] == {8'(dead_bank), 8'(dead_ch), 8'hA3});
      cfg.ecc_on = 1'b0;
      set_all_verdicts(VERDICT_REPAIRABLE, 1'b1);
    end

    $display("test: fuse programming after a test with ECC on merges the bypass test once");
    begin
      logic [CHANNELS*BANKS-1:0] pending;

      // Run a bypass test with a new row in every channel
      new_test();
      clear_alloc();
      for (int c = 0; c < CHANNELS; c++) begin
        alloc_tab[c][row_spare_bank(c, 1'b1)].rows = 1;
        alloc_tab[c][row_spare_bank(c, 1'b1)].row_addr[0] = ROW_W'(17'h0_3C00 + c);
        check($sformatf("channel %0d merges", c), ref_merge(c, row_spare_bank(c, 1'b1)) == REP_OK);
      end

      // Program the fuses after a test with ECC on, then again after a second one
      cfg.ecc_on = 1'b1;
      for (int n = 0; n < 2; n++) begin
        pending = dut.fresh_r;
        new_test();
        check("pending flags kept by a start with ECC on before a fuse command",
              dut.fresh_r == pending);
        run_fuse(
            REP_OK,
            (n == 0) ? "fuse after a test with ECC on" : "second fuse after a test with ECC on");
        check_fuses("fuse after a test with ECC on");
      end
      run_command(1'b0, REP_OK, "soft repair after the fuse commands");
      check_records("soft repair after the fuse commands");
      cfg.ecc_on = 1'b0;
    end

    $display("test: record reads wait at most %0d cycles for the record RAM", REC_WAIT_BOUND);
    foreach (rec_reads[phase]) begin
      string name;
      name = (phase == PHASE_SOFT) ? "soft repair" : ((phase == PHASE_FUSE) ? "fuse program" :
          "fuse load");
      check($sformatf("record reads during %s (seen %0d)", name, rec_reads[phase]),
            rec_reads[phase] > 0);
      if (rec_wait_max[phase] == int'(REC_WAIT_BOUND))
        $display(
            "  %s: %0d reads, longest wait %0d cycles, the bound is reached",
            name,
            rec_reads[phase],
            rec_wait_max[phase]
        );
      else
        $display(
            "  %s: %0d reads, longest wait %0d cycles, below the bound (not a worst case)",
            name,
            rec_reads[phase],
            rec_wait_max[phase]
        );
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
