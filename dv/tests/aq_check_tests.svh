// Requests that meet the program check

// Long flat program, one element a row over both banks
// A write pass comes first, then passes of one element a row that read the value the last pass
// left and write its complement, then a read of the whole region. Every element is one word, so
// 31 passes give a check of 499 words while a channel runs about 16,000 column commands.
function automatic void long_check_program(ref insn_word_t words[$], input int passes);
  region_t region = full_region();
  int rows = region.row_hi - region.row_lo + 1;
  words.delete();
  element(words, region, '{w0()});
  for (int pass = 0; pass < passes; pass++) begin
    for (int row = region.row_lo; row <= region.row_hi; row++) begin
      region_t one_row;
      one_row = region;
      one_row.row_lo = row;
      one_row.row_hi = row;
      if (pass % 2 == 0) element(words, one_row, '{r0(), w1()});
      else element(words, one_row, '{r1(), w0()});
    end
  end
  if (passes % 2 == 0) element(words, region, '{r0()});
  else element(words, region, '{r1()});
  finish(words);
endfunction

function automatic insn_word_t bare_word(opcode_e opcode);
  insn_word_t word = '0;
  word[127:124] = opcode;
  return word;
endfunction

// Write one program word by APB and into the reference store
task automatic put_word(int pc, insn_word_t word);
  code[pc] = word;
  reference.store[pc] = word;
  reg_write(REG_PROG_ADDR, 32'(pc));
  for (int k = 0; k < 4; k++) reg_write(REG_PROG_WDATA0 + 16'(4 * k), word[32*k+:32]);
endtask

// Write a register and return its PREADY cycle
// The bus model sees PREADY on a falling edge and returns one falling edge later, so the PREADY
// cycle is the one before the return.
task automatic timed_write(logic [15:0] addr, logic [31:0] data, output longint ready);
  reg_write(addr, data);
  ready = cycle - 1;
endtask

// Poll STATUS back to back until the check has ended
// The end lies after the call of the last read that showed checking and no later than the return
// of the first read that did not. Both are counted from the PREADY cycle of START.
task automatic measure_check(longint started, output longint after, output longint by);
  logic [31:0] status;
  after = 0;
  by = -1;
  while (by < 0 && cycle - started < 200_000) begin
    longint called;
    called = cycle;
    reg_read(REG_STATUS, status);
    if (status[1:0] == 2'd1) after = called - started;
    else by = cycle - started;
  end
  if (by < 0) fail("the check did not end within 200000 cycles");
endtask

// Require the check to be still running after a write, which shows that the write landed in it
task automatic expect_checking(string what);
  logic [31:0] status;
  reg_read(REG_STATUS, status);
  if (status[1:0] != 2'd1)
    fail($sformatf("%s: STATUS %08h after the write, the check had already ended", what, status));
endtask

task automatic expect_bound(longint unsigned expected, string what);
  longint unsigned bound;
  reg_read64(REG_BOUND_LO, bound);
  expect_equal(bound, expected, what);
endtask

// Start the long program and write ABORT the given number of cycles into its check
// A channel may close with one PREA when its banks are not known to be precharged, and issues
// nothing else.
task automatic abort_during_check(longint delay, bit prea_allowed);
  logic [31:0] value;
  longint started;
  longint aborted;

  reg_write(REG_CTRL, 32'h4);
  reg_write(REG_IRQ_STATUS, 32'hF);
  start_test();
  started = cycle - 1;
  while (cycle < started + delay) @(negedge clk);
  timed_write(REG_CTRL, 32'h2, aborted);
  for (int ch = 0; ch < CHANNELS; ch++) `AQ_ON_CHANNEL(ch, board.abort_requested())
  expect_checking("ABORT");
  note($sformatf("ABORT answered %0d cycles after START, inside the check", aborted - started));
  wait_idle(100_000);

  // Check the registers of an aborted test
  reg_read(REG_STATUS, value);
  expect_equal(value[4:0], 5'b01000, "STATUS state, BUSY, TEST_DONE and CHECK_FAIL");
  reg_read(REG_ERROR, value);
  expect_equal(value, 0, "ERROR after the abort");
  reg_read(REG_IRQ_STATUS, value);
  expect_equal(value[3:0], 4'b0001, "IRQ_STATUS after the abort");
  reg_read(REG_CHAN_ENDED, value);
  expect_equal(value[CHANNELS-1:0], cfg.chan_enable, "CHAN_ENDED");
  expect_bound(reference.bound, "BOUND of the aborted test");
  repeat (20) @(posedge clk);

  // Check every channel and its commands
  for (int ch = 0; ch < CHANNELS; ch++) begin
    longint unsigned acts;
    longint unsigned pres;
    longint unsigned preas;
    longint unsigned refs;
    longint unsigned columns;
    if (!cfg.chan_enable[ch]) continue;
    check_channel(ch, int'(CH_ABORTED));
    `AQ_GET(ch, acts, array.acts)
    `AQ_GET(ch, pres, array.pres)
    `AQ_GET(ch, preas, array.preas)
    `AQ_GET(ch, refs, array.refs)
    `AQ_GET(ch, columns, array.column_commands())
    note($sformatf("ch%0d: %0d ACT, %0d PRE, %0d PREA, %0d REF, %0d column commands", ch, acts,
                   pres, preas, refs, columns));
    if (acts + pres + refs + columns != 0 || preas > longint'(prea_allowed))
      fail($sformatf("ch%0d: commands beyond the closing %s", ch,
                     prea_allowed ? "PREA" : "of a precharged channel, which is none"));
  end
  expect_closed();
endtask

// ABORT while the checker runs takes effect when the check ends
task automatic test_abort_in_check();
  tb_cfg_t c = default_cfg();
  longint started;
  longint after;
  longint by;
  configure(c);
  clear_arrays();
  for (int ch = 0; ch < CHANNELS; ch++) inject_march_faults(ch);
  long_check_program(code, 31);
  load_program(code);
  note($sformatf("long program of %0d words", code.size()));

  note("first test after reset, ABORT at once after START");
  abort_during_check(0, 1);

  note("the same program to its end, to measure the check and precharge every bank");
  start_test();
  started = cycle - 1;
  measure_check(started, after, by);
  note($sformatf("check ended between %0d and %0d cycles after START", after, by));
  run_and_check(1_000_000);
  expect_closed();

  note("ABORT halfway through the check, every bank precharged");
  abort_during_check(after / 2, 0);
endtask

// CHAN_ABORT while the checker runs has no effect
task automatic test_chan_abort_in_check();
  tb_cfg_t c = default_cfg();
  logic [31:0] value;
  int last;
  longint started;
  longint written;
  longint after;
  longint by;
  configure(c);
  clear_arrays();
  for (int ch = 0; ch < CHANNELS; ch++) inject_march_faults(ch);
  long_check_program(code, 31);
  load_program(code);
  last = code.size() - 1;

  // Measure the check on a copy that fails at its last word, so that no channel starts
  note($sformatf("long program of %0d words, measured with a LOOP_END in place of its END",
                 code.size()));
  put_word(last, bare_word(OPC_LOOP_END));
  start_test(0);
  started = cycle - 1;
  measure_check(started, after, by);
  wait_idle(10_000);
  note($sformatf("check ended between %0d and %0d cycles after START", after, by));
  if (after < 1000) fail("the check is too short for three writes inside it");
  put_word(last, bare_word(OPC_END));
  reg_write(REG_CTRL, 32'h4);

  // Write CHAN_ABORT at once, halfway and 100 cycles before the measured end
  start_test();
  started = cycle - 1;
  for (int k = 0; k < 3; k++) begin
    longint delay;
    delay = (k == 0) ? 0 : (k == 1) ? after / 2 : after - 100;
    while (cycle < started + delay) @(negedge clk);
    timed_write(REG_CHAN_ABORT, 32'(cfg.chan_enable), written);
    expect_checking("CHAN_ABORT");
    note($sformatf("CHAN_ABORT answered %0d cycles after START, inside the check",
                   written - started));
  end
  run_and_check(1_000_000, 1);
  reg_read(REG_ERROR, value);
  expect_equal(value, 0, "ERROR");
  reg_read(REG_CHAN_ENDED, value);
  expect_equal(value[CHANNELS-1:0], cfg.chan_enable, "CHAN_ENDED");
  expect_bound(reference.bound, "BOUND");
  expect_closed();
endtask

// ERROR_CLEAR swept across the end of a failing and of a passing check
// March C- over four rows runs in three forms that differ in two words: the old error has an
// illegal word at pc 1, the new error a LOOP_END in place of the END at pc 6, and the passing
// form is the program itself. Before each run the old error and WRITE_REFUSED are set. The
// length of a check in cycles is not given, so the end is bracketed by polling STATUS and the
// PREADY cycle of ERROR_CLEAR is moved one cycle at a time from 8 cycles before the bracket to 8
// after it.
localparam int CLEAR_MARGIN = 8;

typedef enum int {
  FORM_OLD,
  FORM_NEW,
  FORM_PASS
} check_form_e;

task automatic set_form(check_form_e form, insn_word_t original[$]);
  int last = original.size() - 1;
  put_word(1, (form == FORM_OLD) ? '0 : original[1]);
  put_word(last, (form == FORM_NEW) ? bare_word(OPC_LOOP_END) : original[last]);
endtask

// Leave the old error and WRITE_REFUSED in ERROR
task automatic set_old_error(insn_word_t original[$]);
  logic [31:0] value;
  set_form(FORM_OLD, original);
  start_test(0);
  wait_idle(20_000);
  reg_write(REG_CTRL, 32'h9, 1);
  reg_read(REG_ERROR, value);
  if (value != ((32'h1 << 16) | (32'h1 << 18) | (32'd1 << 4) | 32'(CHK_ILLEGAL_OPCODE)))
    fail($sformatf("ERROR %08h before the run, expected CHK_ILLEGAL_OPCODE at pc 1 with CHECK_FAIL and WRITE_REFUSED",
                   value));
endtask

// One run with ERROR_CLEAR answered in the given cycle after START, returning ERROR
task automatic clear_at(check_form_e form, insn_word_t original[$], longint offset,
                        longint latency, output longint answered, output logic [31:0] error_bits);
  logic [31:0] status;
  longint started;
  set_old_error(original);
  set_form(form, original);
  start_test(form == FORM_PASS);
  started = cycle - 1;
  while (cycle < started + offset - latency) @(negedge clk);
  timed_write(REG_CTRL, 32'h4, answered);
  answered -= started;
  wait_idle(100_000);
  if (form == FORM_PASS) expect_models_clean($sformatf("with ERROR_CLEAR at %0d", answered));
  reg_read(REG_STATUS, status);
  if (form == FORM_PASS) expect_equal(status[4:3], 2'b01, "STATUS CHECK_FAIL and TEST_DONE");
  else expect_equal(status[4:3], 2'b10, "STATUS CHECK_FAIL and TEST_DONE");
  reg_read(REG_ERROR, error_bits);
endtask

task automatic sweep_clear(check_form_e form, insn_word_t original[$]);
  logic [31:0] error_bits;
  logic [31:0] new_error;
  logic [4:0] new_code;
  longint started;
  longint after;
  longint by;
  longint issued;
  longint answered;
  longint latency;
  longint last_new = -1;
  longint first_clear = -1;
  int outcome[longint];
  int new_runs = 0;
  int clear_runs = 0;
  string name = (form == FORM_PASS) ? "passing check" : "failing check";

  // Bracket the end of the check
  set_old_error(original);
  set_form(form, original);
  start_test(form == FORM_PASS);
  started = cycle - 1;
  measure_check(started, after, by);
  wait_idle(100_000);
  new_code = reference.chk_err;
  new_error = (32'h1 << 16) | (32'(new_code[4]) << 13) | (32'(reference.chk_pc) << 4) |
      32'(new_code[3:0]);
  if (form == FORM_PASS) begin
    longint first;
    first = -1;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      longint command;
      `AQ_GET(ch, command, array.first_command)
      if (first < 0 || command < first) first = command;
    end
    note($sformatf("%s: ended between %0d and %0d cycles after START, first command %0d cycles after START",
                   name, after, by, first - started));
  end else begin
    note($sformatf("%s: ended between %0d and %0d cycles after START with %s at pc %0d", name,
                   after, by, reference.chk_err.name(), reference.chk_pc));
  end

  // Measure the latency from the falling edge before a write to its PREADY cycle
  @(negedge clk);
  issued = cycle;
  timed_write(REG_CTRL, 32'h0, answered);
  latency = answered - issued;
  if (after - CLEAR_MARGIN - latency <= 2) fail($sformatf("%s: too short to sweep", name));

  // Sweep, then sort the outcomes by the cycle in which ERROR_CLEAR was answered
  for (longint offset = after - CLEAR_MARGIN; offset <= by + CLEAR_MARGIN; offset++) begin
    int kind;
    clear_at(form, original, offset, latency, answered, error_bits);
    if (answered != offset)
      note($sformatf("ERROR_CLEAR answered %0d cycles after START, aimed at %0d", answered,
                     offset));
    if (error_bits == 0) kind = 1;
    else if (form != FORM_PASS && error_bits == new_error) kind = 0;
    else begin
      kind = 2;
      fail($sformatf("%s: ERROR %08h with ERROR_CLEAR %0d cycles after START, expected %s0",
                     name, error_bits, answered,
                     (form == FORM_PASS) ? "" : $sformatf("%08h or ", new_error)));
    end
    if (outcome.exists(answered) && outcome[answered] != kind)
      fail($sformatf("%s: two outcomes for ERROR_CLEAR %0d cycles after START", name, answered));
    outcome[answered] = kind;
  end
  foreach (outcome[at]) begin
    if (outcome[at] == 1) begin
      clear_runs++;
      if (first_clear < 0) first_clear = at;
    end else if (outcome[at] == 0) begin
      new_runs++;
      last_new = at;
      if (first_clear >= 0)
        fail($sformatf("%s: new error at %0d after a clear took effect at %0d", name, at,
                       first_clear));
    end
  end
  if (outcome.first(answered) && answered > after)
    fail($sformatf("%s: no ERROR_CLEAR before the end", name));
  if (outcome.last(answered) && answered <= by)
    fail($sformatf("%s: no ERROR_CLEAR after the end", name));

  if (form == FORM_PASS) begin
    note($sformatf("%s: ERROR read 0 in all %0d cycles", name, clear_runs));
  end else begin
    note($sformatf("%s: new error up to %0d cycles after START (%0d cycles), cleared from %0d on (%0d cycles)",
                   name, last_new, new_runs, first_clear, clear_runs));
    if (new_runs == 0 || clear_runs == 0)
      fail($sformatf("%s: the sweep did not cross the end of the check", name));
  end
endtask

task automatic test_error_clear_at_check();
  tb_cfg_t c = default_cfg();
  insn_word_t original[$];
  configure(c);
  clear_arrays();
  for (int ch = 0; ch < CHANNELS; ch++) inject_march_faults(ch);
  code.delete();
  march_c_minus(code, short_region());
  original = code;
  load_program(code);

  note("failing check, CHK_LOOP_UNBALANCED at the last word");
  sweep_clear(FORM_NEW, original);

  note("passing check after the old error");
  sweep_clear(FORM_PASS, original);

  note("the passing form runs to a clean end");
  set_form(FORM_PASS, original);
  start_test();
  run_and_check(300_000, 1);
endtask

// BOUND after passing and failing checks
// A branch skips a loop of 2^24 elements over the whole array, so the bound passes 2^32 while the
// test runs March C- over four rows alone.
function automatic void skipped_loop_program(ref insn_word_t words[$], input int depth);
  int skip;
  words.delete();
  skip = branch_ahead(words, COND_ALWAYS);
  for (int level = 0; level < depth; level++) loop_begin(words, 1 << 24);
  element(words, full_region(), '{r0(), w1(), r1(), w0()});
  for (int level = 0; level < depth; level++) loop_end(words);
  land(words, skip);
  march_c_minus(words, short_region());
endfunction

task automatic test_bound_after_check_fail();
  tb_cfg_t c = default_cfg();
  int last;
  configure(c);
  clear_arrays();
  for (int ch = 0; ch < CHANNELS; ch++) inject_march_faults(ch);
  skipped_loop_program(code, 1);
  last = code.size() - 1;
  load_program(code);

  note("passing check, re-read count 0");
  start_test();
  run_and_check(300_000);
  note($sformatf("reference bound %0d", reference.bound));
  if (reference.bound < 64'd1 << 32) fail("the bound does not reach BOUND_HI");
  expect_bound(reference.bound, "BOUND after a passing check");

  note($sformatf("LOOP_END in place of the END at pc %0d", last));
  code[last] = bare_word(OPC_LOOP_END);
  finish(code);
  expect_refused(CHK_LOOP_UNBALANCED, last);
  expect_bound(0, "BOUND after CHK_LOOP_UNBALANCED");

  note("passing check, re-read count 2");
  c.reread = 2;
  configure(c);
  skipped_loop_program(code, 1);
  load_program(code);
  start_test();
  run_and_check(300_000);
  note($sformatf("reference bound %0d", reference.bound));
  expect_bound(reference.bound, "BOUND after a passing check with re-reads");

  note("two nested loops of 2^24 overflow the bound");
  skipped_loop_program(code, 2);
  expect_refused(CHK_BOUND_OVERFLOW, 5);
  expect_bound(0, "BOUND after CHK_BOUND_OVERFLOW");
endtask

// Conjugate targets whose rows leave the element's rows

function automatic uop_t conjugate_op(bit write, dsrc_e src);
  return op(write, src, TGT_CONJUGATE);
endfunction

// Start a program that the checker must refuse at the given pc, naming the case on acceptance
task automatic expect_conjugate_refused(int pc, string what);
  logic [31:0] value;
  note($sformatf("%s, refused at pc %0d", what, pc));
  expect_region_refused(pc);
  reg_read(REG_ERROR, value);
  if (value[16] == 0) fail($sformatf("the checker accepted %s", what));
  wait_idle(100_000);
endtask

// Three elements whose conjugate rows leave their rows, each refused at its last word
task automatic test_region_conjugate_rows();
  tb_cfg_t c = default_cfg();
  region_t r;
  int rows = 1 << c.row_bits;
  configure(c);
  clear_arrays();

  // Write the conjugate from an extension word over rows 2 to M - 1
  r = full_region();
  r.row_lo = 2;
  code.delete();
  element(code, r, '{w0()});
  element(code, r, '{r0(), w1(), r1(), w0(), conjugate_op(1, SRC_ONE)});
  element(code, r, '{r0()});
  finish(code);
  expect_conjugate_refused(2, $sformatf("conjugate writes over rows 2 to %0d", rows - 1));

  // Read the conjugate over rows 0 to M - 3
  r = full_region();
  r.row_hi = rows - 3;
  code.delete();
  element(code, r, '{w0()});
  element(code, r, '{r0(), conjugate_op(0, SRC_ZERO)}, 1);
  finish(code);
  expect_conjugate_refused(1, $sformatf("conjugate reads over rows 0 to %0d", rows - 3));

  // Cut a word-line pair of a four-row array
  // Rows 0 to M - 2 would pass the rule of larger arrays, but with row_bits 2 the conjugate of
  // row 2 is row 3.
  c.row_bits = 2;
  configure(c);
  r = full_region();
  r.row_hi = 2;
  code.delete();
  element(code, r, '{w0(), conjugate_op(0, SRC_ZERO)});
  finish(code);
  expect_conjugate_refused(0, "conjugate reads over rows 0 to 2 of a four-row array");
endtask

// Conjugate writes and reads over rows 0 to M - 1 of bank 0 and rows 1 to M - 2 of bank 1
// Each step writes its conjugate word to 1, reads it back linked to the write and writes 0 again,
// so every read expects the background on a fault-free array.
function automatic void conjugate_program(ref insn_word_t words[$], input region_t r);
  element(words, r, '{w0()});
  element(words, r,
          '{r0(), conjugate_op(1, SRC_ONE), linked(conjugate_op(0, SRC_ONE)),
            conjugate_op(1, SRC_ZERO)});
  element(words, r, '{conjugate_op(0, SRC_ZERO), r0()}, 1);
  element(words, r, '{r0()});
endfunction

task automatic test_region_conjugate_whole();
  region_t whole;
  region_t inner;
  int rows;
  configure(default_cfg());
  clear_arrays();
  rows = 1 << cfg.row_bits;
  whole = full_region();
  whole.bank_lo = 0;
  whole.bank_hi = 0;
  inner = full_region();
  inner.bank_lo = 1;
  inner.bank_hi = 1;
  inner.row_lo = 1;
  inner.row_hi = rows - 2;
  code.delete();
  conjugate_program(code, whole);
  conjugate_program(code, inner);
  finish(code);
  load_program(code);
  note($sformatf("conjugate steps over rows 0 to %0d of bank 0 and 1 to %0d of bank 1, %0d words",
                 rows - 1, rows - 2, code.size()));
  start_test();
  run_and_check(2_000_000, 1);

  // Check for false fails and for words outside the inner rows
  for (int ch = 0; ch < CHANNELS; ch++) begin
    sb_counts_t counts;
    int records;
    int accessed;
    int written;
    `AQ_GET(ch, counts, board.counts())
    `AQ_GET(ch, records, board.record_count())
    `AQ_ON_CHANNEL(ch, array.words_outside(1, inner.row_lo, inner.row_hi, accessed, written))
    note($sformatf("ch%0d: %0d failing words, %0d records, bank 1 rows 0 and %0d: %0d words accessed, %0d written",
                   ch, counts.fail_words, records, rows - 1, accessed, written));
    if (counts.fail_words != 0 || records != 0)
      fail($sformatf("ch%0d: %0d failing words and %0d records on a fault-free array", ch,
                     counts.fail_words, records));
    if (written != 0)
      fail($sformatf("ch%0d: %0d words written outside rows %0d to %0d of bank 1", ch, written,
                     inner.row_lo, inner.row_hi));
    else if (accessed != 0)
      fail($sformatf("ch%0d: %0d words read outside rows %0d to %0d of bank 1", ch, accessed,
                     inner.row_lo, inner.row_hi));
  end
endtask

task automatic run_check_test(string name, output bit found);
  found = 1;
  case (name)
    "abort_in_check": test_abort_in_check();
    "chan_abort_in_check": test_chan_abort_in_check();
    "error_clear_at_check": test_error_clear_at_check();
    "bound_after_check_fail": test_bound_after_check_fail();
    "region_conjugate_rows": test_region_conjugate_rows();
    "region_conjugate_whole": test_region_conjugate_whole();
    default: found = 0;
  endcase
endtask
