// Program window reads during a test

localparam longint WINDOW_WATCHDOG = 1_000_000;

// Loop count of the test program, so that the loop runs far past every test's time budget
localparam int WINDOW_LOOPS = 1 << 24;

// Loop count that the reference expands, more iterations than any run reaches before its ABORT
localparam int WINDOW_REF_LOOPS = 200_000;

// Bound from the ABORT to the first idle cycle, the one that abort_in_pause uses
localparam longint WINDOW_ABORT_LIMIT = 2_000;

// Words written beside the program, 511 included for the wrap of PROG_ADDR
int window_pcs[$] = '{100, 101, 102, 255, 256, 401, 510, 511};

// Trace the APB phases and the fall of o_busy, sampled where the bus model samples PREADY
longint window_setup = -1;
longint window_ready = -1;
longint window_idle = -1;
bit window_busy_before = 0;
always @(negedge clk) begin
  #1;
  if (apb_bus.psel && !apb_bus.penable) window_setup = cycle;
  if (apb_bus.psel && apb_bus.penable && apb_bus.pready) window_ready = cycle;
  if (window_busy_before && !busy) window_idle = cycle;
  window_busy_before = busy;
end

insn_word_t window_store[int];
int window_reads = 0;
longint window_abort_ready;
bit window_found;

// Loop of two one-word elements on one word, which keeps the channels fetching
function automatic void window_program(ref insn_word_t words[$], input int count);
  region_t one_word = '{bank_lo: 0, bank_hi: 0, row_lo: 0, row_hi: 0, col_lo: 0, col_hi: 0};
  words.delete();
  loop_begin(words, count);
  element(words, one_word, '{w0()});
  element(words, one_word, '{r0()});
  loop_end(words);
  finish(words);
endfunction

// Load the program and distinct words at the other read addresses
task automatic window_load();
  code.delete();
  window_program(code, WINDOW_LOOPS);
  load_program(code);
  window_store.delete();
  foreach (code[i]) window_store[i] = code[i];
  foreach (window_pcs[i]) begin
    int pc = window_pcs[i];
    meet_write_word(pc, meet_word(pc));
    window_store[pc] = meet_word(pc);
    reference.store[pc] = meet_word(pc);
  end
endtask

// Arm the models, write START and wait until the channels run
// The reference expands a copy with a shorter loop, whose stream is a prefix of the real one.
task automatic window_start();
  insn_word_t short_code[$];
  insn_word_t loop_word;
  logic [31:0] status;
  longint waited;
  if (!reference.check()) fail("reference checker rejects the loop program");
  note($sformatf("loop of %0d iterations, bound %0d", WINDOW_LOOPS, reference.bound));
  window_program(short_code, WINDOW_REF_LOOPS);
  loop_word = reference.store[0];
  reference.store[0] = short_code[0];
  reference.expand();
  reference.store[0] = loop_word;
  for (int ch = 0; ch < CHANNELS; ch++) begin
    `AQ_ON_CHANNEL(ch, array.start_test(cfg.chan_enable[ch]))
    if (cfg.chan_enable[ch]) begin
      `AQ_ON_CHANNEL(ch, board.start(reference, cfg.reread, cfg.rd_latency, cfg.rd_timeout, 1))
    end else begin
      `AQ_ON_CHANNEL(ch, board.start(null, cfg.reread, cfg.rd_latency, cfg.rd_timeout, 0))
    end
  end
  wait_fuse_load();
  reg_write(REG_CTRL, 32'h1);
  waited = cycle;
  do reg_read(REG_STATUS, status); while (status[1:0] != 2'd2 && cycle - waited < 50_000);
  if (status[1:0] != 2'd2) fail($sformatf("STATUS %08h, the test never reached running", status));
  note($sformatf("running %0d cycles after START", cycle - waited));
endtask

// Expect the test still running with no channel ended
task automatic window_expect_running(string when);
  logic [31:0] value;
  reg_read(REG_STATUS, value);
  expect_equal(value[2:0], 3'b110, $sformatf("STATUS BUSY and STATE %s", when));
  reg_read(REG_CHAN_ENDED, value);
  expect_equal(value, 0, $sformatf("CHAN_ENDED %s", when));
endtask

// Column commands of each channel so far
task automatic window_commands(output longint unsigned counts[CHANNELS]);
  for (int ch = 0; ch < CHANNELS; ch++) `AQ_GET(ch, counts[ch], array.column_commands())
endtask

// Expect every channel to have issued commands since the earlier count
task automatic window_expect_progress(longint unsigned start_counts[CHANNELS], longint since);
  longint unsigned after[CHANNELS];
  window_commands(after);
  for (int ch = 0; ch < CHANNELS; ch++) begin
    if (after[ch] <= start_counts[ch])
      fail($sformatf("ch%0d issued no column command while the program was read", ch));
  end
  note($sformatf(
       "ch0 issued %0d column commands in %0d cycles", after[0] - start_counts[0], cycle - since));
endtask

// One APB read of PROG_RDATAk, answered in T + 5 with T = S + 1 because no other access waits
task automatic window_apb_read(int k, int pc, string when = "during the test");
  logic [31:0] value;
  bit error;
  window_ready = -1;
  apb.read(REG_PROG_RDATA0 + 16'(4 * k), value, error);
  window_reads++;
  if (error) fail($sformatf("PROG_RDATA%0d at pc %0d %s: PSLVERR or no PREADY", k, pc, when));
  if (window_ready < 0) begin
    fail($sformatf(
         "PROG_RDATA%0d at pc %0d %s: no PREADY within %0d cycles", k, pc, when, apb.timeout_cycles
         ));
    return;
  end
  if (window_ready != window_setup + 6)
    fail($sformatf(
         "PROG_RDATA%0d at pc %0d %s: taken in %0d, PREADY in T + %0d, expected T + 5",
         k,
         pc,
         when,
         window_setup + 1,
         window_ready - window_setup - 1
         ));
  expect_equal(value, window_store[pc][32*k+:32], $sformatf(
               "PROG_RDATA%0d at pc %0d %s", k, pc, when));
endtask

// Runs of program addresses read back, the last one wrapping from 511 to 0
task automatic window_read_runs(bit by_tap);
  int firsts[5] = '{0, 100, 255, 401, 510};
  int lengths[5] = '{5, 3, 2, 1, 3};
  logic [31:0] value;
  foreach (firsts[r]) begin
    reg_write(REG_PROG_ADDR, 32'(firsts[r]));
    for (int i = 0; i < lengths[r]; i++) begin
      int pc = (firsts[r] + i) % PROG_DEPTH;
      for (int k = 0; k < 4; k++) begin
        repeat ((window_reads * 5) % 7) @(posedge clk);
        if (by_tap) window_tap_read(k, pc);
        else window_apb_read(k, pc);
      end
    end
  end
  reg_read(REG_PROG_ADDR, value);
  expect_equal(value, 1, "PROG_ADDR after the read at pc 0 that follows 511");
endtask

// One TAP read of PROG_RDATAk with an APB access presented right behind it
// The read is taken in c + 3 and answered in c + 8, c being the cycle of its TCK edge. The APB
// access, set up in c + 3 and presented in c + 4, is taken when the read answers, performed in
// c + 9 and ready in c + 11. It reads PROG_ADDR, or writes ABORT when abort is set. The TAP takes
// the acknowledge through two stages, so the first capture, seven TCK cycles after the edge, is
// past the answer with a TCK cycle to spare.
task automatic window_tap_read(int k, int pc, bit abort = 0);
  logic [49:0] captured;
  logic [31:0] data;
  logic [31:0] apb_data;
  logic [15:0] addr;
  longint edge_cycle;
  longint request_edge;
  longint apb_setup;
  longint apb_ready;
  int phase = 300 + (window_reads * 389) % 1500;
  int status;
  bit error;
  bit clear;

  // Keep the TCK edge of the request away from the clk edges
  meet_phase(phase);
  request_edge = meet_scan_edge($time);
  clear = meet_edge_distance(request_edge) >= 300;
  while (!clear) begin
    phase += 500;
    meet_phase(phase);
    request_edge = meet_scan_edge($time);
    clear = meet_edge_distance(request_edge) >= 300;
  end
  edge_cycle = meet_cycle_at(request_edge);
  window_reads++;
  fork
    begin
      meet_scan_to_update(1, REG_PROG_RDATA0 + 16'(4 * k), 32'h0, captured);
      meet_leave_update();
      request_edge = meet_tap_edge;
      jtag.idle(4);
      meet_scan_to_update(0, 16'h0, 32'h0, captured);
      meet_leave_update();
    end
    begin
      meet_wait_cycle(edge_cycle + 3);
      window_ready = -1;
      if (abort) apb.write(REG_CTRL, 32'h2, error);
      else apb.read(REG_PROG_ADDR, apb_data, error);
      apb_setup = window_setup;
      apb_ready = window_ready;
      if (abort) for (int ch = 0; ch < CHANNELS; ch++) `AQ_ON_CHANNEL(ch, board.abort_requested())
    end
  join

  // Expect the answer at the first capture
  status = int'(captured[1:0]);
  data   = captured[33:2];
  addr   = captured[49:34];
  if (status == 3) begin
    fail($sformatf("TAP read of PROG_RDATA%0d at pc %0d: BUSY seven TCK cycles after it", k, pc));
    meet_tap_poll(status, data, addr);
  end
  expect_equal(status, 0, $sformatf("TAP status of PROG_RDATA%0d at pc %0d", k, pc));
  expect_equal(data, window_store[pc][32*k+:32], $sformatf(
               "TAP read of PROG_RDATA%0d at pc %0d", k, pc));
  expect_equal(addr, REG_PROG_RDATA0 + 16'(4 * k), "TAP address of the PROG_RDATA read");

  // Expect the APB access behind it ready in c + 11
  expect_equal(meet_cycle_at(request_edge), edge_cycle, "predicted cycle of the TAP edge");
  if (error)
    fail($sformatf(
         "APB %s behind the TAP read: PSLVERR or no PREADY", abort ? "ABORT" : "PROG_ADDR read"));
  expect_equal(apb_setup - edge_cycle, 3, "setup cycle of the APB access after the TCK edge");
  if (apb_ready - edge_cycle != 11)
    fail($sformatf(
         "%s behind the TAP read of PROG_RDATA%0d at pc %0d: PREADY in c + %0d, expected c + 11",
         abort ? "ABORT" : "PROG_ADDR read",
         k,
         pc,
         apb_ready - edge_cycle
         ));
  if (!abort)
    expect_equal(apb_data, (k == 3) ? (pc + 1) % PROG_DEPTH : pc, $sformatf(
                 "PROG_ADDR behind the TAP read of PROG_RDATA%0d at pc %0d", k, pc));
  window_abort_ready = apb_ready;
endtask

// Wait for the end of an aborted test and check its results
task automatic window_expect_aborted(longint abort_ready);
  logic [31:0] value;
  while (window_idle < 0 && cycle - abort_ready < 50_000) @(posedge clk);
  if (window_idle < 0) begin
    fail($sformatf("still busy %0d cycles after the ABORT", cycle - abort_ready));
    return;
  end
  note($sformatf("idle %0d cycles after the PREADY of the ABORT", window_idle - abort_ready));
  if (window_idle - abort_ready > WINDOW_ABORT_LIMIT)
    fail($sformatf(
         "the test ended %0d cycles after the ABORT, expected %0d at most",
         window_idle - abort_ready,
         WINDOW_ABORT_LIMIT
         ));
  repeat (20) @(posedge clk);
  reg_read(REG_STATUS, value);
  expect_equal(value[3:0], 4'b1000, "STATUS TEST_DONE and STATE after the ABORT");
  for (int ch = 0; ch < CHANNELS; ch++) check_channel(ch, int'(CH_ABORTED));
  check_gfail();
  expect_closed();
endtask

// APB reads of the program during a test that fetches in every cycle, then ABORT behind one
task automatic test_window_read(bit lockstep);
  tb_cfg_t c = default_cfg();
  longint unsigned start_counts[CHANNELS];
  longint since;
  longint abort_setup;
  longint abort_ready;
  bit error;

  c.lockstep = lockstep;
  configure(c);
  clear_arrays();
  window_load();
  window_start();
  repeat (500) @(posedge clk);

  // Read the program and the other words back
  note("PROG_RDATA0 to PROG_RDATA3 by APB while the channels loop");
  window_commands(start_counts);
  since = cycle;
  window_read_runs(0);
  window_expect_running("after the reads");
  window_expect_progress(start_counts, since);

  // Write ABORT right behind a read
  note("ABORT right behind a PROG_RDATA read");
  reg_write(REG_PROG_ADDR, 32'd2);
  window_apb_read(2, 2, "just before the ABORT");
  window_idle  = -1;
  window_ready = -1;
  apb.write(REG_CTRL, 32'h2, error);
  abort_setup = window_setup;
  abort_ready = window_ready;
  for (int ch = 0; ch < CHANNELS; ch++) `AQ_ON_CHANNEL(ch, board.abort_requested())
  if (error) fail("ABORT write: PSLVERR or no PREADY");
  expect_equal(abort_ready - abort_setup, 4, "PREADY of the ABORT write after its setup cycle");
  window_expect_aborted(abort_ready);
  note($sformatf("%0d program reads checked", window_reads));
endtask

// TAP reads of the program during the same test, then an APB ABORT that waits behind one
task automatic test_window_tap(bit lockstep);
  tb_cfg_t c = default_cfg();
  longint unsigned start_counts[CHANNELS];
  longint since;
  longint abort_ready;

  c.lockstep = lockstep;
  configure(c);
  clear_arrays();
  window_load();
  meet_select_access();
  window_start();
  repeat (500) @(posedge clk);

  // Read the program and the other words back
  note("PROG_RDATA0 to PROG_RDATA3 by the TAP while the channels loop");
  window_commands(start_counts);
  since = cycle;
  window_read_runs(1);
  window_expect_running("after the TAP reads");
  window_expect_progress(start_counts, since);

  // Present an APB ABORT behind a TAP read
  note("APB ABORT presented behind a TAP PROG_RDATA read");
  reg_write(REG_PROG_ADDR, 32'd401);
  window_idle = -1;
  window_tap_read(1, 401, 1);
  abort_ready = window_abort_ready;
  window_expect_aborted(abort_ready);
  note($sformatf("%0d program reads checked", window_reads));
endtask

task automatic run_window_test(string name, output bit found);
  window_found = 1;
  fork
    begin
      case (name)
        "window_read_in_test": test_window_read(0);
        "window_read_lockstep": test_window_read(1);
        "window_tap_read": test_window_tap(0);
        "window_tap_lockstep": test_window_tap(1);
        default: window_found = 0;
      endcase
    end
    begin
      string text;
      repeat (WINDOW_WATCHDOG) @(posedge clk);
      text = $sformatf("watchdog: %s did not end within %0d cycles", name, WINDOW_WATCHDOG);

      // Print past the error limit, because the reads that wait have used it up
      if (test_errors >= 40) $display("ERROR [%0d] %s", cycle, text);
      fail(text);
    end
  join_any
  disable fork;
  found = window_found;
endtask
