// Channel error, abort and merge rules

// Count the cycles with o_irq set while a test watches it
bit irq_watch = 0;
int irq_cycles = 0;
always @(posedge clk) if (irq_watch && irq) irq_cycles++;

// First cycle with o_busy at 0 after it was 1, sampled where the bus model samples PREADY
longint idle_from = -1;
bit busy_before = 0;
always @(negedge clk) begin
  if (busy_before && !busy) idle_from = cycle;
  busy_before = busy;
end

// ERROR and IRQ_STATUS against the values a step must leave
task automatic expect_flags(logic [31:0] error_bits, logic [3:0] irq_bits, string when);
  logic [31:0] value;
  reg_read(REG_ERROR, value);
  if (value != error_bits)
    fail($sformatf("ERROR %08h %s, expected %08h (CHAN_ERROR %0d)", value, when, error_bits,
                   error_bits[20]));
  reg_read(REG_IRQ_STATUS, value);
  if (value[3:0] != irq_bits)
    fail($sformatf("IRQ_STATUS %04b %s, expected %04b", value[3:0], when, irq_bits));
endtask

task automatic clear_flags();
  reg_write(REG_CTRL, 32'h4);
  reg_write(REG_IRQ_STATUS, 32'hF);
endtask

// Wait for the end of a test in which one channel ends hung or in error
task automatic expect_chan_error(int failing, ch_state_e state);
  wait_idle(300_000);
  repeat (20) @(posedge clk);
  for (int ch = 0; ch < CHANNELS; ch++) begin
    if (ch == failing) check_channel(ch, int'(state), state != CH_HUNG);
    else check_channel(ch);
  end
  expect_flags(32'h1 << 20, 4'b1001, $sformatf("after ch%0d ended %s", failing, state.name()));
  expect_equal(irq, 1, "o_irq with IRQ_ENABLE.ERROR");
endtask

// CH_STATUS.STATE and the CHAN_ENDED bit of one channel
task automatic expect_state(int ch, int state, string when);
  logic [31:0] value;
  reg_read(REG_CHAN_BASE + 16'(ch * CHAN_WINDOW) + CH_STATUS, value);
  expect_equal(value[2:0], state, $sformatf("ch%0d CH_STATUS.STATE %s", ch, when));
  reg_read(REG_CHAN_ENDED, value);
  expect_equal(value[ch], state != int'(CH_DISABLED), $sformatf("ch%0d CHAN_ENDED %s", ch, when));
endtask

// Clear ERROR and IRQ_STATUS, then turn the failed channel off and on again while idle
task automatic toggle_enable(int ch, ch_state_e state);
  logic [CHANNELS-1:0] enable = cfg.chan_enable;
  logic [CHANNELS-1:0] without = enable & ~(CHANNELS'(1) << ch);
  logic [31:0] value;

  clear_flags();
  expect_flags(0, 0, "after the clears");
  repeat (2) @(posedge clk);
  expect_equal(irq, 0, "o_irq after the clears");
  note($sformatf("CHAN_ENABLE %0h, %0h, 0 and %0h in turn", without, enable, enable));

  // Write every enable pattern, watching o_irq
  irq_cycles = 0;
  irq_watch  = 1;
  reg_write(REG_CHAN_ENABLE, 32'(without));
  expect_state(ch, int'(CH_DISABLED), "with its enable clear");
  expect_flags(0, 0, $sformatf("after CHAN_ENABLE %0h", without));
  reg_write(REG_CHAN_ENABLE, 32'(enable));
  expect_state(ch, int'(state), "with its enable set again");
  expect_flags(0, 0, $sformatf("after CHAN_ENABLE %0h", enable));
  reg_write(REG_CHAN_ENABLE, 32'h0);
  expect_flags(0, 0, "after CHAN_ENABLE 0");
  reg_write(REG_CHAN_ENABLE, 32'(enable));
  repeat (16) @(posedge clk);
  irq_watch = 0;
  expect_flags(0, 0, "after the enables were restored");
  expect_equal(irq_cycles, 0, "cycles with o_irq set while the enables changed");
  reg_read(REG_CHAN_ENABLE, value);
  expect_equal(value[CHANNELS-1:0], enable, "CHAN_ENABLE");
endtask

// Re-enabling a channel that ended hung or in error is no new channel error
task automatic test_chan_error_on_enable();
  tb_cfg_t c = default_cfg();
  c.hang_limit = 300;
  c.rd_timeout = 64;
  configure(c);
  clear_arrays();
  for (int ch = 0; ch < CHANNELS; ch++) inject_march_faults(ch);
  code.delete();
  march_c_minus(code, full_region());
  load_program(code);
  reg_write(REG_IRQ_ENABLE, 32'h8);

  note($sformatf("ch%0d column lane hangs", CHANNELS - 1));
  clear_flags();
  start_test();
  g_chan[CHANNELS-1].array.hang_col_from = g_chan[CHANNELS-1].array.cycle + 1000;
  expect_chan_error(CHANNELS - 1, CH_HUNG);
  g_chan[CHANNELS-1].array.hang_col_from = -1;
  toggle_enable(CHANNELS - 1, CH_HUNG);

  note("clean test on every channel");
  clear_flags();
  start_test();
  run_and_check(300_000);
  expect_flags(0, 4'b0001, "after a clean test");

  note("ch0 loses the return of read 100");
  g_chan[0].array.drop_reads = '{100};
  clear_flags();
  start_test();
  expect_chan_error(0, CH_ERROR);
  toggle_enable(0, CH_ERROR);

  note("ch0 loses the same return in a later test");
  clear_flags();
  start_test();
  expect_chan_error(0, CH_ERROR);
  g_chan[0].array.drop_reads.delete();
  reg_write(REG_IRQ_ENABLE, 32'h0);
endtask

// ABORT swept across the end of a failing check
// The failing program is the long flat program with a LOOP_END in place of its END, so its check
// runs for about 13,000 cycles. The passing program is March C- over four rows, written over
// the first words of the long one. Each run fails the check with ABORT answered in one cycle of
// the sweep, then starts the passing program, whose channels must all end done.
localparam int ABORT_MARGIN = 8;

task automatic use_words(insn_word_t words[$], int count);
  for (int pc = 0; pc < count; pc++) put_word(pc, words[pc]);
endtask

// ERROR that the failing check leaves
function automatic logic [31:0] check_error_word();
  logic [4:0] code_bits = reference.chk_err;
  return (32'h1 << 16) | (32'(code_bits[4]) << 13) | (32'(reference.chk_pc) << 4) |
      32'(code_bits[3:0]);
endfunction

// One failing check with ABORT answered the given number of cycles after START, then a passing
// test
task automatic abort_then_pass(insn_word_t failing[$], insn_word_t passing[$], longint offset,
                               longint latency, output longint answered, output bit in_check);
  logic [31:0] value;
  logic [31:0] error_bits;
  longint started;
  string when;

  // Fail the check with ABORT near its end
  use_words(failing, passing.size());
  clear_flags();
  start_test(0);
  error_bits = check_error_word();
  started = cycle - 1;
  while (cycle < started + offset - latency) @(negedge clk);
  timed_write(REG_CTRL, 32'h2, answered);
  reg_read(REG_STATUS, value);
  in_check = value[1:0] == 2'd1;
  wait_idle(20_000);
  note($sformatf("ABORT %0d cycles after START, performed %0d after o_busy fell, then STATE %0d",
                 answered - started, answered - 2 - idle_from, value[1:0]));
  answered -= started;
  when = $sformatf("with ABORT answered %0d cycles after START", answered);
  reg_read(REG_STATUS, value);
  expect_equal(value[4:0], 5'b10000, $sformatf("STATUS CHECK_FAIL, TEST_DONE, BUSY and STATE %s",
                                               when));
  expect_flags(error_bits, 4'b1010, $sformatf("after the failing check %s", when));
  for (int ch = 0; ch < CHANNELS; ch++) begin
    longint unsigned commands;
    `AQ_GET(ch, commands, array.commands())
    expect_equal(commands, 0, $sformatf("ch%0d commands after the failing check %s", ch, when));
  end

  // Run the passing program to its end
  use_words(passing, passing.size());
  clear_flags();
  start_test();
  run_and_check(300_000);
  reg_read(REG_STATUS, value);
  expect_equal(value[4:0], 5'b01000, $sformatf("STATUS of the next test, ABORT at %0d", answered));
  expect_flags(0, 4'b0001, $sformatf("after the next test, ABORT at %0d", answered));
  reg_read(REG_CHAN_ENDED, value);
  expect_equal(value[CHANNELS-1:0], cfg.chan_enable, "CHAN_ENDED after the next test");
  expect_closed();
endtask

task automatic test_abort_at_check_fail();
  tb_cfg_t c = default_cfg();
  insn_word_t failing[$];
  insn_word_t passing[$];
  longint started;
  longint after;
  longint by;
  longint issued;
  longint answered;
  longint latency;
  int checking_runs = 0;
  int late_runs = 0;
  int last;

  configure(c);
  clear_arrays();
  for (int ch = 0; ch < CHANNELS; ch++) inject_march_faults(ch);
  long_check_program(failing, 31);
  last = failing.size() - 1;
  failing[last] = bare_word(OPC_LOOP_END);
  march_c_minus(passing, short_region());
  code = failing;
  load_program(failing);
  note($sformatf("failing program of %0d words, passing program of %0d words", failing.size(),
                 passing.size()));

  // Bracket the end of the failing check
  reg_write(REG_CTRL, 32'h4);
  start_test(0);
  started = cycle - 1;
  measure_check(started, after, by);
  wait_idle(20_000);
  note($sformatf("check ended between %0d and %0d cycles after START with %s at pc %0d", after,
                 by, reference.chk_err.name(), reference.chk_pc));
  if (reference.chk_pc != last) fail($sformatf("the reference fails at pc %0d", reference.chk_pc));

  // Measure the latency from the falling edge before a write to its PREADY cycle
  @(negedge clk);
  issued = cycle;
  timed_write(REG_CTRL, 32'h0, answered);
  latency = answered - issued;
  if (after - ABORT_MARGIN - latency <= 2) fail("the check is too short to sweep");

  // Sweep the ABORT across the end
  for (longint offset = after - ABORT_MARGIN; offset <= by + ABORT_MARGIN; offset++) begin
    bit in_check;
    abort_then_pass(failing, passing, offset, latency, answered, in_check);
    if (answered != offset)
      note($sformatf("ABORT answered %0d cycles after START, aimed at %0d", answered, offset));
    if (in_check) checking_runs++;
    if (answered > by) late_runs++;
  end
  note($sformatf("%0d runs, still checking after the ABORT in %0d, ABORT after the bracket in %0d",
                 by - after + 2 * ABORT_MARGIN + 1, checking_runs, late_runs));
  if (checking_runs == 0 || late_runs == 0) fail("the sweep did not cross the end of the check");
endtask

// Retired records and spares in use of one channel, read through the repair window
task automatic count_spares(int ch, output int retired, output int used);
  logic [31:0] value;
  retired = 0;
  used = 0;
  for (int bank = 0; bank <= cfg.banks_m1; bank++) begin
    reg_write(REG_REPAIR_BASE + 16'h04, 32'(bank << 8) | (32'(ch) << 16));
    reg_read(REG_REPAIR_BASE + 16'h0C, value);
    used += int'(value[3:0]) + int'(value[10:8]);
    for (int spare = 0; spare < SPARES; spare++) begin
      repair_record(ch, bank, spare, value);
      retired += value[17];
    end
  end
endtask

task automatic set_enable(logic [CHANNELS-1:0] enable);
  cfg.chan_enable = enable;
  reg_write(REG_CHAN_ENABLE, 32'(enable));
endtask

// A soft repair after a test of other channels merges no allocation twice
// Test 1 runs on channels 0 and 1 and is merged. Test 2 runs on channel 1 alone, which clears
// MERGED. With channel 0 enabled again, the next SOFT_REPAIR must merge the new allocation of
// channel 1 and leave the records of channel 0 as the first merge left them.
task automatic test_merge_once();
  tb_cfg_t c = default_cfg();
  int unsigned shifts_before[CHANNELS];
  int unsigned updates_before[CHANNELS];
  int retired;
  int used;
  int used_before;
  logic [31:0] value;

  c.chan_enable = 'b11;
  prepare(c);

  // Merge test 1 of channels 0 and 1
  note("test 1 on ch0 and ch1");
  word_line(0, 0, 2);
  stuck_cell(0, 0, 9, 5, 4, 1);
  word_line(0, 1, 12);
  column_line_fail(1, 0, 4, 0, 15);
  stuck_cell(1, 1, 6, 3, 7, 0);
  load_march(c.banks_m1);
  run_program();
  soft_repair();
  count_spares(0, retired, used_before);
  note($sformatf("ch0 holds %0d records after the first merge", used_before));
  if (used_before < 3) fail("ch0 took fewer spares than its faults need");

  // Run test 2 on channel 1 alone
  note("test 2 on ch1 alone, a new word line and cell");
  word_line(1, 1, 9);
  stuck_cell(1, 0, 11, 6, 20, 1);
  set_enable('b10);
  run_program();
  reg_read(REG_REPAIR_BASE, value);
  expect_equal(value[7], 0, "REP_STATUS.MERGED after test 2");
  if (alloc_rows[bank_key(1, 1)].size() + alloc_cols[bank_key(1, 1)].size() +
      alloc_rows[bank_key(1, 0)].size() + alloc_cols[bank_key(1, 0)].size() == 0)
    fail("ch1 allocated nothing in test 2");

  // Enable channel 0 again and repair
  set_enable('b11);
  for (int ch = 0; ch < CHANNELS; ch++) begin
    `AQ_GET(ch, shifts_before[ch], chain.shifts)
    `AQ_GET(ch, updates_before[ch], chain.updates)
  end
  note("soft repair with ch0 enabled again");
  reg_write(REG_CTRL, 32'h8);
  expect_repair_result(REP_OK, 0, "second soft repair");
  reg_read(REG_REPAIR_BASE, value);
  expect_equal(value[7], 1, "REP_STATUS.MERGED after the second soft repair");
  for (int ch = 0; ch < CHANNELS; ch++) begin
    int unsigned shifts;
    int unsigned updates;
    `AQ_GET(ch, shifts, chain.shifts)
    `AQ_GET(ch, updates, chain.updates)
    expect_equal(shifts - shifts_before[ch], 2 * REP_CHAIN_LEN, $sformatf("ch%0d chain shifts",
                 ch));
    expect_equal(updates - updates_before[ch], 1, $sformatf("ch%0d chain updates", ch));
  end

  // Merge the new allocation of channel 1 alone in the testbench records
  for (int bank = 0; bank <= cfg.banks_m1; bank++)
    if (!bank_repairable[bank_key(1, bank)])
      fail($sformatf("ch1 bank %0d is not repairable", bank));
  expect_equal(pending_in_reach(), cfg.banks_m1 + 1, "pending banks of the second soft repair");
  merge_model();

  // Check channel 0 unchanged and channel 1 merged
  count_spares(0, retired, used);
  note($sformatf("ch0: %0d retired records and %0d spares in use after the second soft repair",
                 retired, used));
  expect_equal(retired, 0, "ch0 retired records after the second soft repair");
  expect_equal(used, used_before, "ch0 spares in use after the second soft repair");
  check_records();

  // Retest both channels through the spares
  note("retest on ch0 and ch1");
  run_program();
  expect_no_fails("after the second soft repair");
endtask

// Spares in use of one channel and bank, from REP_USED
task automatic spares_used(int ch, int bank, output int used);
  logic [31:0] value;
  reg_write(REG_REPAIR_BASE + 16'h04, 32'(bank << 8) | (32'(ch) << 16));
  reg_read(REG_REPAIR_BASE + 16'h0C, value);
  used = int'(value[3:0]) + int'(value[10:8]);
endtask

// REP_USED and every REP_REC_DATA of all channels and banks, in that order
task automatic read_window(output logic [31:0] words[$]);
  logic [31:0] value;
  words.delete();
  for (int ch = 0; ch < CHANNELS; ch++) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      reg_write(REG_REPAIR_BASE + 16'h04, 32'(bank << 8) | (32'(ch) << 16));
      reg_read(REG_REPAIR_BASE + 16'h0C, value);
      words.push_back(value);
      for (int spare = 0; spare < SPARES; spare++) begin
        repair_record(ch, bank, spare, value);
        words.push_back(value);
      end
    end
  end
endtask

// Change banks_m1 alone while the engine is idle
task automatic set_banks(int banks_m1);
  cfg.banks_m1 = banks_m1;
  reg_write(REG_GEOMETRY, geometry_word(cfg));
  note($sformatf("GEOMETRY banks_m1 %0d", banks_m1));
endtask

// Clear the spare hits and run the loaded program again, which must find no fail
task automatic retest(string when);
  for (int ch = 0; ch < CHANNELS; ch++) `AQ_ON_CHANNEL(ch, array.clear_spare_hits())
  run_program();
  expect_no_fails(when);
endtask

// An allocation left out by CHAN_ENABLE is merged by the first command that enables its channel
// The test runs on channels 0 and 1. SOFT_REPAIR with channel 0 alone must leave channel 1
// pending, so that SOFT_REPAIR with channel 1 alone merges it.
task automatic test_merge_enable_split();
  tb_cfg_t c = default_cfg();
  int retired;
  int used;
  int used_first;
  c.chan_enable = 'b11;
  prepare(c);

  // Test channels 0 and 1
  note("test on ch0 and ch1, repairable faults on both");
  word_line(0, 0, 3);
  stuck_cell(0, 1, 7, 2, 5, 1);
  column_line_fail(1, 0, 6, 0, 15);
  word_line(1, 1, 11);
  stuck_cell(1, 0, 4, 1, 9, 0);
  load_march(c.banks_m1);
  run_program();
  for (int ch = 0; ch < 2; ch++)
    if (alloc_rows[bank_key(ch, 0)].size() + alloc_cols[bank_key(ch, 0)].size() == 0 ||
        alloc_rows[bank_key(ch, 1)].size() + alloc_cols[bank_key(ch, 1)].size() == 0)
      fail($sformatf("ch%0d left a faulty bank without allocation", ch));

  // Merge channel 0 alone
  set_enable('b01);
  soft_repair();
  count_spares(0, retired, used_first);
  count_spares(1, retired, used);
  note($sformatf("after the merge of ch0: %0d spares in use on ch0, %0d on ch1", used_first, used));
  if (used_first == 0) fail("ch0 allocation not merged by the soft repair that enabled it");
  expect_equal(used, 0, "ch1 spares in use after the soft repair of ch0 alone");

  // Merge channel 1 alone
  set_enable('b10);
  expect_equal(pending_in_reach(), cfg.banks_m1 + 1, "pending banks of ch1");
  soft_repair();
  for (int bank = 0; bank <= cfg.banks_m1; bank++) begin
    spares_used(1, bank, used);
    note($sformatf("ch1 bank %0d: REP_USED %0d after the soft repair of ch1 alone", bank, used));
    if (used == 0)
      fail($sformatf("ch1 bank %0d allocation not merged by the soft repair of ch1", bank));
  end
  count_spares(0, retired, used);
  expect_equal(retired, 0, "ch0 retired records after the soft repair of ch1");
  expect_equal(used, used_first, "ch0 spares in use after the soft repair of ch1");

  // Program both channels
  set_enable('b11);
  expect_equal(pending_in_reach(), 0, "pending banks before fuse programming");
  fuse_program();
  for (int ch = 0; ch < 2; ch++) begin
    int words = 0;
    for (int bank = 0; bank < BANKS; bank++)
      for (int spare = 0; spare < SPARES; spare++)
        if (expected_rec[ch][bank][spare].valid) begin
          words++;
          expect_equal(fuse.word(fuse_address(ch, bank, spare)),
                       32'(expected_rec[ch][bank][spare]), $sformatf(
                       "ch%0d bank %0d spare %0d fuse word", ch, bank, spare));
        end
    note($sformatf("ch%0d: %0d records in the fuses", ch, words));
    if (words == 0) fail($sformatf("ch%0d has no record to program", ch));
  end

  note("retest on ch0 and ch1");
  retest("after the split merges");
endtask

// An allocation above banks_m1 is merged by the first command whose banks_m1 covers it
// GEOMETRY is locked only while the engine is busy, so banks_m1 can be lowered between the test
// and the command.
task automatic test_merge_banks_split();
  tb_cfg_t c = default_cfg();
  int high = 3;
  int used;
  int used_low;
  c.banks_m1 = high;
  c.chan_enable = 'b11;
  prepare(c);

  note($sformatf("test of banks 0 to %0d, repairable faults in bank 0 and bank %0d", high, high));
  word_line(0, 0, 5);
  stuck_cell(0, 0, 9, 2, 3, 1);
  column_line_fail(0, high, 4, 0, 15);
  stuck_cell(0, high, 12, 1, 17, 0);
  stuck_cell(1, high, 6, 6, 8, 1);
  load_march(c.banks_m1);
  run_program();
  foreach (alloc_rows[key])
    if (alloc_rows[key].size() + alloc_cols[key].size() != 0)
      note($sformatf("ch%0d bank %0d allocated", key / BANKS, key % BANKS));

  // Merge bank 0 with banks_m1 at 1
  set_banks(1);
  soft_repair();
  spares_used(0, 0, used_low);
  note($sformatf("ch0 bank 0: REP_USED %0d after the soft repair with banks_m1 1", used_low));
  if (used_low == 0) fail("ch0 bank 0 allocation not merged");
  for (int ch = 0; ch < 2; ch++) begin
    spares_used(ch, high, used);
    expect_equal(used, 0, $sformatf("ch%0d bank %0d REP_USED with banks_m1 1", ch, high));
  end

  // Merge the high bank with banks_m1 restored
  expect_equal(pending_in_reach(), 0, "pending banks in reach with banks_m1 1");
  set_banks(high);
  expect_equal(pending_in_reach(), 2 * (high - 1), "pending banks in reach with banks_m1 restored");
  soft_repair();
  for (int ch = 0; ch < 2; ch++) begin
    spares_used(ch, high, used);
    note($sformatf("ch%0d bank %0d: REP_USED %0d after the soft repair with banks_m1 %0d", ch,
                   high, used, high));
    if (used == 0) fail($sformatf("ch%0d bank %0d allocation not merged", ch, high));
  end
  spares_used(0, 0, used);
  expect_equal(used, used_low, "ch0 bank 0 REP_USED after the second soft repair");

  fuse_program();
  note("retest of banks 0 to 3");
  retest("after the split merges");
endtask

// SOFT_REPAIR reports an unrepairable bank each time, at the lowest channel and then the lowest
// bank, and a repeat changes no record
// With two_banks, channel 2 also has an unrepairable bank 0, which the merge reaches first but
// the place rule puts after bank 2 of channel 1.
task automatic test_soft_repeat_unrepairable(bit two_banks);
  tb_cfg_t c = default_cfg();
  logic [31:0] first_words[$];
  logic [31:0] second_words[$];
  logic [31:0] value;
  int used;
  int fuse_words;
  c.banks_m1 = 3;
  prepare(c);

  note("nine word lines in ch1 bank 2, repairable faults on ch0, ch1 and ch2");
  for (int row = 0; row < 9; row++) word_line(1, 2, row);
  word_line(0, 1, 5);
  stuck_cell(0, 3, 8, 4, 6, 1);
  stuck_cell(1, 0, 2, 2, 2, 0);
  column_line_fail(1, 3, 1, 0, 15);
  stuck_cell(2 % CHANNELS, 2, 7, 3, 11, 1);
  if (two_banks) begin
    note("nine word lines in ch2 bank 0 as well");
    for (int row = 4; row < 13; row++) word_line(2 % CHANNELS, 0, row);
  end
  load_march(c.banks_m1);
  run_program();
  if (bank_repairable[bank_key(1, 2)]) fail("ch1 bank 2 is not unrepairable");

  // First soft repair merges the repairable banks
  soft_repair(REP_UNREPAIRABLE);
  for (int spare = 0; spare < SPARES; spare++)
    expect_equal(expected_rec[1][2][spare].valid, 0, $sformatf("ch1 bank 2 spare %0d merged",
                 spare));
  spares_used(0, 1, used);
  if (used == 0) fail("ch0 bank 1 not merged by the first soft repair");
  spares_used(1, 3, used);
  if (used == 0) fail("ch1 bank 3 not merged by the first soft repair");
  read_window(first_words);

  // A repeat has nothing to merge and reports the same place
  expect_equal(pending_in_reach(), 0, "pending banks before the second soft repair");
  soft_repair(REP_UNREPAIRABLE);
  reg_read(REG_REPAIR_BASE, value);
  expect_equal(value[15:8], 1, "ch of the second REP_UNREPAIRABLE");
  expect_equal(value[23:16], 2, "bank of the second REP_UNREPAIRABLE");
  read_window(second_words);
  foreach (first_words[i])
    if (second_words[i] !== first_words[i]) begin
      fail($sformatf("repair window word %0d changed from %08h to %08h in the second soft repair",
                     i, first_words[i], second_words[i]));
      break;
    end
  note($sformatf("%0d repair window words unchanged by the second soft repair",
                 first_words.size()));

  // Fuse programming is refused at the same place
  fuse_program(REP_UNREPAIRABLE);

  // Without channel 1 the check passes and every record is programmed
  set_enable(two_banks ? 'b1001 : 'b1101);
  fuse_program();
  fuse_words = 0;
  for (int bank = 0; bank < BANKS; bank++)
    for (int spare = 0; spare < SPARES; spare++)
      fuse_words += expected_rec[1][bank][spare].valid;
  note($sformatf("ch1 has %0d records in the fuses while it is not enabled", fuse_words));
  if (fuse_words == 0) fail("ch1 has no merged record to program");
  for (int bank = 0; bank < BANKS; bank++)
    for (int spare = 0; spare < SPARES; spare++)
      if (expected_rec[1][bank][spare].valid)
        expect_equal(fuse.word(fuse_address(1, bank, spare)), 32'(expected_rec[1][bank][spare]),
                     $sformatf("ch1 bank %0d spare %0d fuse word", bank, spare));

  note("retest of the channels without an unrepairable bank");
  retest("on the repairable channels");
endtask

task automatic run_release_test(string name, output bit found);
  found = 1;
  case (name)
    "chan_error_on_enable": test_chan_error_on_enable();
    "abort_at_check_fail": test_abort_at_check_fail();
    "merge_once": test_merge_once();
    "merge_enable_split": test_merge_enable_split();
    "merge_banks_split": test_merge_banks_split();
    "soft_repeat_unrepairable": test_soft_repeat_unrepairable(0);
    "soft_unrepairable_order": test_soft_repeat_unrepairable(1);
    default: found = 0;
  endcase
endtask
