// Requests that meet and resets of one clock domain

localparam longint MEET_WATCHDOG = 4_000_000;

// Edges closer than this to a clk edge are not judged, as a real synchronizer could go either way
localparam longint MEET_MARGIN_PS = 50;

// Trace the APB phases and o_busy
// Sampled just after the falling edge, where the bus model drives and samples, so each value
// belongs to the cycle that the tb counter names.
longint meet_setup = -1;
longint meet_ready = -1;
bit meet_trace = 0;
bit meet_busy_at[longint];
always @(negedge clk) begin
  #1;
  if (apb_bus.psel && !apb_bus.penable) meet_setup = cycle;
  if (apb_bus.psel && apb_bus.penable && apb_bus.pready) meet_ready = cycle;
  if (meet_trace) meet_busy_at[cycle] = busy;
end

// Results handed out of forked threads
int meet_tap_status;
logic [31:0] meet_tap_data;
logic [15:0] meet_tap_addr;
longint meet_tap_edge;
longint meet_op_edge;
logic [31:0] meet_apb_data;
bit meet_apb_err;
longint meet_apb_take;
logic [31:0] meet_values[16];
longint meet_takes[16];
bit meet_found;

// Outcomes of one clear sweep
int meet_set_count = 0;
int meet_clear_count = 0;

// Cases that a timing rule judged, and those with an edge too close to a clk edge
int meet_judged = 0;
int meet_unjudged = 0;

// Order bookkeeping of one sweep
int meet_flip;
int meet_apb_first_count;
int meet_tap_first_count;

// Cycle in which a time falls, counted like the tb counter
function automatic longint meet_cycle_at(longint t);
  return (t - longint'(CLK_PERIOD) / 2) / longint'(CLK_PERIOD) + 1;
endfunction

// Time of the rising clk edge that begins a cycle of the tb counter
function automatic longint meet_edge_at(longint n);
  return (n - 1) * longint'(CLK_PERIOD) + longint'(CLK_PERIOD) / 2;
endfunction

// Distance from a time to the nearest rising clk edge
function automatic longint meet_edge_distance(longint t);
  longint since_edge = t - meet_edge_at(meet_cycle_at(t));
  longint to_edge = meet_edge_at(meet_cycle_at(t) + 1) - t;
  return (since_edge < to_edge) ? since_edge : to_edge;
endfunction

// Rising TCK edge that leaves Update-DR in a REG_ACCESS scan started now
function automatic longint meet_scan_edge(longint t0);
  return t0 + 109 * longint'(jtag.tck_half_ps);
endfunction

// Answer of a TAP access met by rst_n, from the TCK edge after its acknowledge and the reset
// The access is performed in cycle c + perform_after, c being the cycle of its TCK edge, and its
// acknowledge rises at the edge that begins two cycles later. L1 is the first clk edge after
// rst_fall. Returns 1 for the access's own result, 0 for NOT_READY and -1 when an edge is too
// close to judge.
function automatic int meet_rst_answer(longint tap_edge, int perform_after, longint rst_fall,
                                       output bit performed);
  longint period = 2 * longint'(jtag.tck_half_ps);
  longint performed_cycle = meet_cycle_at(tap_edge) + longint'(perform_after);
  longint l1 = meet_cycle_at(rst_fall) + 1;
  longint ack = meet_edge_at(performed_cycle + 2);
  longint l2 = meet_edge_at(l1 + 1);
  longint t1 = tap_edge + ((ack - tap_edge) / period + 1) * period;
  performed = performed_cycle < l1;
  if (meet_edge_distance(tap_edge) < MEET_MARGIN_PS) return -1;
  if (meet_edge_distance(rst_fall) < MEET_MARGIN_PS) return -1;
  if (performed_cycle + 2 > l1) return 0;
  if (t1 - ack < MEET_MARGIN_PS) return -1;
  if (t1 > l2 - MEET_MARGIN_PS && t1 < l2 + MEET_MARGIN_PS) return -1;
  return (t1 < l2) ? 1 : 0;
endfunction

// STATUS bit [4] that a capture at time t must show around a reset of hold clk cycles
// The crossing is not ready from L2 to H6. It is ready again at H6, or later if the TAP still
// holds its request, which the TAP drops by the third TCK edge after L2 once it sees the crossing
// not ready. The request then takes two clk edges to be sampled low and the crossing is ready
// from the next edge. The bit lags the crossing by up to three TCK cycles. Returns -1 when a
// capture falls where either value is allowed.
function automatic int meet_ready_bit(longint t, longint tap_edge, longint rst_fall, int hold);
  longint period = 2 * longint'(jtag.tck_half_ps);
  longint lag = 3 * period + MEET_MARGIN_PS;
  longint l1 = meet_cycle_at(rst_fall) + 1;
  longint l2 = meet_edge_at(l1 + 1);
  longint h6 = meet_edge_at(l1 + longint'(hold) + 5);
  longint since = l2 - tap_edge;
  longint u1;
  longint ready_by;

  // First TCK edge after L2 on the grid of the running TCK
  u1 = tap_edge + (since >= 0 ? since / period + 1 : -((-since) / period)) * period;
  if (u1 - l2 < MEET_MARGIN_PS) u1 += period;
  ready_by = meet_edge_at(meet_cycle_at(u1 + 2 * period) + 3);
  if (ready_by < h6) ready_by = h6;
  if (t - lag >= ready_by) return 1;
  if (t - lag >= l2 && t <= h6 - MEET_MARGIN_PS) return 0;
  return -1;
endfunction

// Capture STATUS through the STATUS instruction, then select REG_ACCESS again
task automatic meet_status_capture(output logic [31:0] value);
  logic [ 31:0] captured;
  logic [159:0] shifted;
  jtag.ir_scan(TAP_STATUS, captured);
  jtag.dr_scan(160'h0, 32, shifted);
  value = shifted[31:0];
  meet_select_access();
endtask

// Capture the low five STATUS bits again and again from Run-Test/Idle, keeping each capture edge
task automatic meet_status_samples(int count, ref longint times[$], ref logic [4:0] values[$]);
  logic [159:0] shifted;
  logic unused;
  jtag.clock(1, 0, unused);
  repeat (count) begin
    jtag.clock(0, 0, unused);
    times.push_back($time + longint'(jtag.tck_half_ps));
    jtag.clock(0, 0, unused);
    jtag.shift(160'h0, 5, shifted);
    values.push_back(shifted[4:0]);
    jtag.clock(1, 0, unused);
    jtag.clock(1, 0, unused);
  end

  // Select-DR back to Run-Test/Idle through Capture, Exit1 and Update
  jtag.clock(0, 0, unused);
  jtag.clock(1, 0, unused);
  jtag.clock(1, 0, unused);
  jtag.clock(0, 0, unused);
endtask

// Return in the given cycle before its falling edge, so that an APB call sets up in it
task automatic meet_wait_cycle(longint target);
  while (cycle < target) begin
    @(posedge clk);
    #1;
  end
endtask

// Move the sub-cycle phase of the next TAP scan
task automatic meet_phase(int phase_ps);
  @(posedge clk);
  #(phase_ps);
endtask

// Shift one REG_ACCESS word and stop in Update-DR
task automatic meet_scan_to_update(int op, logic [15:0] addr, logic [31:0] wdata,
                                   output logic [49:0] captured);
  logic [159:0] shifted;
  logic unused;
  jtag.clock(1, 0, unused);
  jtag.clock(0, 0, unused);
  jtag.clock(0, 0, unused);
  jtag.shift(160'({addr, wdata, 2'(op)}), 50, shifted);
  jtag.clock(1, 0, unused);
  captured = shifted[49:0];
endtask

// Leave Update-DR for Run-Test/Idle and keep the time of that rising edge
task automatic meet_leave_update();
  logic unused;
  meet_tap_edge = $time + longint'(jtag.tck_half_ps);
  jtag.clock(0, 0, unused);
endtask

// Poll with OP 0 until the status is no longer BUSY
task automatic meet_tap_poll(output int status, output logic [31:0] rdata,
                             output logic [15:0] raddr);
  logic [49:0] captured;
  int polls = 0;
  do begin
    jtag.idle(4);
    meet_scan_to_update(0, 16'h0, 32'h0, captured);
    meet_leave_update();
    status = int'(captured[1:0]);
    polls++;
  end while (status == 3 && polls < 200);
  rdata = captured[33:2];
  raddr = captured[49:34];
  if (status == 3) fail("TAP access still BUSY after 200 polls");
endtask

// One TAP access, the instruction register already holding REG_ACCESS
task automatic meet_tap_access(int op, logic [15:0] addr, logic [31:0] wdata);
  logic [49:0] captured;
  meet_scan_to_update(op, addr, wdata, captured);
  meet_leave_update();
  meet_op_edge = meet_tap_edge;
  meet_tap_poll(meet_tap_status, meet_tap_data, meet_tap_addr);
endtask

task automatic meet_select_access();
  logic [31:0] captured;
  jtag.ir_len = 4;
  jtag.ir_scan(TAP_REG_ACCESS, captured);
endtask

// APB access whose take cycle is kept
task automatic meet_apb(bit write, logic [15:0] addr, logic [31:0] wdata);
  if (write) apb.write(addr, wdata, meet_apb_err);
  else apb.read(addr, meet_apb_data, meet_apb_err);
  meet_apb_take = meet_setup + 1;
endtask

// Arm the models and the scoreboards for a START written by the test itself
task automatic meet_arm(bit expect_pass);
  bit passes;
  passes = reference.check();
  if (passes != expect_pass)
    fail($sformatf("reference checker %s the program", passes ? "accepts" : "rejects"));
  if (passes) reference.expand();
  for (int ch = 0; ch < CHANNELS; ch++) begin
    bit launched;
    launched = passes && cfg.chan_enable[ch];
    `AQ_ON_CHANNEL(ch, array.start_test(launched))
    if (cfg.chan_enable[ch]) begin
      `AQ_ON_CHANNEL(ch, board.start(
                     reference, cfg.reread, cfg.rd_latency, cfg.rd_timeout, launched))
    end else begin
      `AQ_ON_CHANNEL(ch, board.start(null, cfg.reread, cfg.rd_latency, cfg.rd_timeout, 0))
    end
  end
endtask

// Take back the tag generation that the models advanced for a start the check refused
task automatic meet_disarm();
  for (int ch = 0; ch < CHANNELS; ch++) begin
    int unsigned generation;
    if (!cfg.chan_enable[ch]) continue;
    `AQ_GET(ch, generation, array.generation)
    generation = (generation + (1 << GEN_W) - 1) % (1 << GEN_W);
    `AQ_ON_CHANNEL(ch, array.generation = generation)
    `AQ_GET(ch, generation, board.generation)
    generation = (generation + (1 << GEN_W) - 1) % (1 << GEN_W);
    `AQ_ON_CHANNEL(ch, board.generation = generation)
  end
endtask

// Every enabled channel and the global count against the scoreboards
task automatic meet_results(int state = int'(CH_DONE));
  repeat (20) @(posedge clk);
  for (int ch = 0; ch < CHANNELS; ch++) if (cfg.chan_enable[ch]) check_channel(ch, state);
  check_gfail();
  expect_closed();
endtask

function automatic insn_word_t meet_word(int pc);
  return {
    32'hD000_0000 | 32'(pc),
    32'hC000_0000 | 32'(pc),
    32'hB000_0000 | 32'(pc),
    32'hA000_0000 | 32'(pc)
  };
endfunction

task automatic meet_write_word(int pc, insn_word_t word);
  reg_write(REG_PROG_ADDR, 32'(pc));
  for (int k = 0; k < 4; k++) reg_write(REG_PROG_WDATA0 + 16'(4 * k), word[32*k+:32]);
endtask

task automatic meet_read_word(int pc, output insn_word_t word);
  logic [31:0] value;
  reg_write(REG_PROG_ADDR, 32'(pc));
  for (int k = 0; k < 4; k++) begin
    reg_read(REG_PROG_RDATA0 + 16'(4 * k), value);
    word[32*k+:32] = value;
  end
endtask

// First cycle after a given one in which the trace shows o_busy at 0
function automatic longint meet_first_idle(longint from);
  for (longint t = from + 1; meet_busy_at.exists(t); t++) if (!meet_busy_at[t]) return t;
  return -1;
endfunction

// Start the order bookkeeping of a sweep
function automatic void meet_order_reset();
  meet_flip = 1000;
  meet_apb_first_count = 0;
  meet_tap_first_count = 0;
endfunction

// Check the order of an APB and a TAP access moved across each other, one cycle at a time
// The TAP access is presented in cycle c + 3, c being the cycle of its TCK edge, and APB wins a
// tie, so APB goes first exactly when it is taken in c + 3 or earlier. The RTL synchronizer has
// no setup time, so a TCK edge just before a clk edge is still seen at that edge.
task automatic meet_check_order(string what, longint apb_take, longint edge_cycle, bit apb_first);
  int offset = int'(apb_take - edge_cycle);
  expect_equal(meet_cycle_at(meet_op_edge), edge_cycle, "predicted cycle of the TAP edge");
  if (apb_first) meet_apb_first_count++;
  else meet_tap_first_count++;
  if (offset <= 3 && !apb_first)
    fail($sformatf("%s: APB taken %0d cycles after the TAP edge went second", what, offset));
  if (offset >= 4 && apb_first)
    fail($sformatf("%s: APB taken %0d cycles after the TAP edge went first", what, offset));
  if (!apb_first && offset < meet_flip) meet_flip = offset;
endtask

function automatic logic [31:0] meet_head0(fail_record_t r);
  return (32'h1 << 31) | (32'(r.bank) << 23) | (32'(r.col) << 17) | 32'(r.row);
endfunction

// APB and TAP reads and writes of the program window in the same and adjacent cycles
task automatic test_meet_prog_ports();
  tb_cfg_t c = default_cfg();
  logic [31:0] value;
  int index = 0;

  configure(c);
  note("distinct words at pc 100 to 219");
  for (int pc = 100; pc < 220; pc++) meet_write_word(pc, meet_word(pc));
  meet_select_access();

  // Read PROG_RDATA3 from both ports
  for (int phase = 0; phase < 2; phase++) begin
    meet_order_reset();
    for (int k = -6; k <= 10; k++) begin
      int pc = 100 + 2 * (index % 50);
      longint edge_cycle;
      logic [31:0] first_word = 32'hD000_0000 | 32'(pc);
      logic [31:0] second_word = 32'hD000_0000 | 32'(pc + 1);
      bit apb_first;
      index++;
      reg_write(REG_PROG_ADDR, 32'(pc));
      meet_phase(phase * 1042 + 300);
      edge_cycle = meet_cycle_at(meet_scan_edge($time));
      fork
        meet_tap_access(1, REG_PROG_RDATA0 + 16'd12, 32'h0);
        begin
          meet_wait_cycle(edge_cycle + k - 1);
          meet_apb(0, REG_PROG_RDATA0 + 16'd12, 32'h0);
        end
      join
      expect_equal(meet_tap_status, 0, $sformatf("TAP status of the PROG_RDATA3 read at %0d", k));
      expect_equal(meet_apb_err, 0, $sformatf("PSLVERR of the PROG_RDATA3 read at %0d", k));
      reg_read(REG_PROG_ADDR, value);
      expect_equal(value, pc + 2, $sformatf("PROG_ADDR after two PROG_RDATA3 reads at %0d", k));
      if (meet_apb_data == first_word && meet_tap_data == second_word) apb_first = 1;
      else if (meet_apb_data == second_word && meet_tap_data == first_word) apb_first = 0;
      else begin
        fail($sformatf(
             "PROG_RDATA3 at pc %0d and %0d: APB read %08h, TAP read %08h",
             pc,
             pc + 1,
             meet_apb_data,
             meet_tap_data
             ));
        continue;
      end
      meet_check_order("PROG_RDATA3 reads", meet_apb_take, edge_cycle, apb_first);
    end
    note($sformatf(
         "reads, phase %0d: APB first %0d times, TAP first %0d times, TAP first from offset %0d",
         phase,
         meet_apb_first_count,
         meet_tap_first_count,
         meet_flip
         ));
  end

  // Write PROG_WDATA3 from both ports
  for (int phase = 0; phase < 2; phase++) begin
    meet_order_reset();
    for (int k = -6; k <= 10; k++) begin
      int pc = 300 + 2 * (index % 90);
      longint edge_cycle;
      logic [31:0] low[3];
      logic [31:0] tap_value = 32'h7A00_0000 | 32'(index);
      logic [31:0] apb_value = 32'h5B00_0000 | 32'(index);
      insn_word_t first;
      insn_word_t second;
      bit apb_first;
      index++;
      for (int w = 0; w < 3; w++) begin
        low[w] = 32'h1000_0000 * (w + 1) | 32'(index);
        reg_write(REG_PROG_WDATA0 + 16'(4 * w), low[w]);
      end
      reg_write(REG_PROG_ADDR, 32'(pc));
      meet_phase(phase * 1042 + 300);
      edge_cycle = meet_cycle_at(meet_scan_edge($time));
      fork
        meet_tap_access(2, REG_PROG_WDATA3, tap_value);
        begin
          meet_wait_cycle(edge_cycle + k - 1);
          meet_apb(1, REG_PROG_WDATA3, apb_value);
        end
      join
      expect_equal(meet_tap_status, 0, $sformatf("TAP status of the PROG_WDATA3 write at %0d", k));
      expect_equal(meet_apb_err, 0, $sformatf("PSLVERR of the PROG_WDATA3 write at %0d", k));
      reg_read(REG_PROG_ADDR, value);
      expect_equal(value, pc + 2, $sformatf("PROG_ADDR after two PROG_WDATA3 writes at %0d", k));
      meet_read_word(pc, first);
      meet_read_word(pc + 1, second);
      if (first[95:0] != {low[2], low[1], low[0]} || second[95:0] != {low[2], low[1], low[0]})
        fail($sformatf("PROG_WDATA0 to 2 not kept in the words at pc %0d and %0d", pc, pc + 1));
      if (first[127:96] == apb_value && second[127:96] == tap_value) apb_first = 1;
      else if (first[127:96] == tap_value && second[127:96] == apb_value) apb_first = 0;
      else begin
        fail($sformatf(
             "PROG_WDATA3 writes: pc %0d holds %08h, pc %0d holds %08h, APB wrote %08h, TAP wrote %08h",
             pc,
             first[127:96],
             pc + 1,
             second[127:96],
             apb_value,
             tap_value
             ));
        continue;
      end
      meet_check_order("PROG_WDATA3 writes", meet_apb_take, edge_cycle, apb_first);
    end
    note($sformatf(
         "writes, phase %0d: APB first %0d times, TAP first %0d times, TAP first from offset %0d",
         phase,
         meet_apb_first_count,
         meet_tap_first_count,
         meet_flip
         ));
  end

  // Stream APB reads past one TAP read, which goes after every APB read taken by c + 3
  for (int trial = 0; trial < 10; trial++) begin
    int pc = 100 + 10 * trial;
    longint edge_cycle;
    int tap_position;
    int ahead = 0;
    reg_write(REG_PROG_ADDR, 32'(pc));
    meet_phase((trial * 389) % CLK_PERIOD);
    edge_cycle = meet_cycle_at(meet_scan_edge($time));
    fork
      meet_tap_access(1, REG_PROG_RDATA0 + 16'd12, 32'h0);
      begin
        meet_wait_cycle(edge_cycle - 40 + 4 * trial);
        for (int j = 0; j < 9; j++) begin
          meet_apb(0, REG_PROG_RDATA0 + 16'd12, 32'h0);
          meet_values[j] = meet_apb_data;
          meet_takes[j]  = meet_apb_take;
        end
      end
    join
    expect_equal(meet_tap_status, 0, "TAP status of the read among APB reads");
    reg_read(REG_PROG_ADDR, value);
    expect_equal(value, pc + 10, $sformatf(
                 "PROG_ADDR after nine APB reads and one TAP read, trial %0d", trial));
    tap_position = int'(meet_tap_data[15:0]) - pc;
    if (meet_tap_data[31:16] != 16'hD000 || tap_position < 0 || tap_position > 9) begin
      fail($sformatf(
           "trial %0d: TAP read %08h, outside pc %0d to %0d", trial, meet_tap_data, pc, pc + 9));
      continue;
    end
    for (int j = 0; j < 9; j++) begin
      int expected = pc + j + ((j >= tap_position) ? 1 : 0);
      expect_equal(meet_values[j], 32'hD000_0000 | 32'(expected), $sformatf(
                   "trial %0d: APB read %0d with the TAP read at place %0d", trial, j, tap_position
                   ));
      if (meet_takes[j] <= edge_cycle + 3) ahead++;
    end
    if (tap_position != ahead)
      fail(
          $sformatf(
          "trial %0d: TAP read served after %0d APB reads, expected %0d", trial, tap_position, ahead
          ));
  end
endtask

// APB and TAP pops, head reads and histogram reads of one channel window
task automatic test_meet_window_ports();
  tb_cfg_t c = default_cfg();
  logic [31:0] status;
  logic [31:0] value;
  logic [159:0] head;
  int popped = 0;
  int records;
  int positions[3] = '{7, 63, 71};

  configure(c);
  clear_arrays();
  for (int ch = 0; ch < CHANNELS; ch++) `AQ_ON_CHANNEL(ch, array.storm = 1)
  code.delete();
  write_read(code, full_region(), 0, 3);
  load_program(code);
  start_test();
  wait_done(400_000, status);
  repeat (20) @(posedge clk);
  check_channel(0, int'(CH_DONE), 0);
  for (int ch = 1; ch < CHANNELS; ch++) check_channel(ch);
  check_gfail();
  `AQ_GET(0, records, board.record_count())
  if (records <= FAIL_FIFO_DEPTH) fail($sformatf("ch0 has only %0d records", records));
  keep_bins(0);
  meet_select_access();

  // Pop from both ports, then a TAP head read against an APB pop
  meet_order_reset();
  for (int k = -6; k <= 10; k++) begin
    for (int kind = 0; kind < 2; kind++) begin
      longint edge_cycle;
      int level = FAIL_FIFO_DEPTH - popped;
      meet_phase(300);
      edge_cycle = meet_cycle_at(meet_scan_edge($time));
      fork
        if (kind == 0) meet_tap_access(2, chan_reg(0, CH_FIFO_POP), 32'h1);
        else meet_tap_access(1, chan_reg(0, CH_HEAD0), 32'h0);
        begin
          meet_wait_cycle(edge_cycle + k - 1);
          meet_apb(1, chan_reg(0, CH_FIFO_POP), 32'h1);
        end
      join
      expect_equal(meet_tap_status, 0, $sformatf("TAP status, kind %0d at %0d", kind, k));
      expect_equal(meet_apb_err, 0, $sformatf("PSLVERR of the pop, kind %0d at %0d", kind, k));
      popped += (kind == 0) ? 2 : 1;
      reg_read(chan_reg(0, CH_FIFO_STATUS), value);
      expect_equal(value[6:0], FAIL_FIFO_DEPTH - popped, $sformatf(
                   "FIFO level after %0d pops, kind %0d at %0d", popped, kind, k));
      read_head(0, 0, head);
      begin
        fail_record_t r;
        `AQ_GET(0, r, board.record_at(popped))
        if (!head_matches(head, r))
          fail($sformatf("head after %0d pops is not predicted record %0d", popped, popped));
      end
      if (kind == 1) begin
        fail_record_t earlier;
        fail_record_t later;
        `AQ_GET(0, earlier, board.record_at(popped - 1))
        `AQ_GET(0, later, board.record_at(popped))
        if (meet_tap_data != meet_head0(earlier) && meet_tap_data != meet_head0(later))
          fail($sformatf(
               "TAP head read %08h at %0d is neither record %0d nor %0d",
               meet_tap_data,
               k,
               popped - 1,
               popped
               ));
        else if (meet_head0(earlier) != meet_head0(later))
          meet_check_order("head read against a pop", meet_apb_take, edge_cycle,
                           meet_tap_data == meet_head0(later));
      end
    end
  end
  note($sformatf(
       "FIFO: APB first %0d times, TAP first %0d times, TAP first from offset %0d, %0d records popped",
       meet_apb_first_count,
       meet_tap_first_count,
       meet_flip,
       popped
       ));

  // Read CH_HIST_DATA from both ports across bins of different counts
  meet_order_reset();
  for (int k = -6; k <= 10; k++) begin
    longint edge_cycle;
    int bin = positions[(k+6)%3];
    longint unsigned first_bin = probe_column_bins.exists(bin) ? probe_column_bins[bin] : 0;
    longint unsigned second_bin = probe_column_bins.exists(bin + 1) ? probe_column_bins[bin+1] : 0;
    bit apb_first;
    if (first_bin == second_bin) fail($sformatf("column bins %0d and %0d are equal", bin, bin + 1));
    reg_write(chan_reg(0, CH_HIST_ADDR), 32'(bin));
    meet_phase(1342);
    edge_cycle = meet_cycle_at(meet_scan_edge($time));
    fork
      meet_tap_access(1, chan_reg(0, CH_HIST_DATA), 32'h0);
      begin
        meet_wait_cycle(edge_cycle + k - 1);
        meet_apb(0, chan_reg(0, CH_HIST_DATA), 32'h0);
      end
    join
    expect_equal(meet_tap_status, 0, $sformatf("TAP status of the CH_HIST_DATA read at %0d", k));
    reg_read(chan_reg(0, CH_HIST_ADDR), value);
    expect_equal(value, bin + 2, $sformatf("CH_HIST_ADDR after two CH_HIST_DATA reads at %0d", k));
    if (meet_apb_data == first_bin && meet_tap_data == second_bin) apb_first = 1;
    else if (meet_apb_data == second_bin && meet_tap_data == first_bin) apb_first = 0;
    else begin
      fail($sformatf(
           "bins %0d and %0d hold %0d and %0d, APB read %0d, TAP read %0d",
           bin,
           bin + 1,
           first_bin,
           second_bin,
           meet_apb_data,
           meet_tap_data
           ));
      continue;
    end
    meet_check_order("CH_HIST_DATA reads", meet_apb_take, edge_cycle, apb_first);
  end
  note($sformatf(
       "histogram: APB first %0d times, TAP first %0d times, TAP first from offset %0d",
       meet_apb_first_count,
       meet_tap_first_count,
       meet_flip
       ));
  compare_kept_bins(0, cfg.banks_m1 + 1);
endtask

// APB START against a TAP write of a locked register, PROG_WDATA3 and HANG in turn
task automatic test_meet_start_write();
  tb_cfg_t c = default_cfg();
  logic [31:0] value;
  logic [31:0] status;
  logic [31:0] error_bits;
  insn_word_t original;
  insn_word_t poison;
  insn_word_t word;
  logic [31:0] check_error;
  logic [4:0] code_bits;
  int last;
  int flip[2] = '{1000, 1000};
  int firsts[2][2] = '{'{0, 0}, '{0, 0}};

  configure(c);
  clear_arrays();
  for (int ch = 0; ch < CHANNELS; ch++) inject_march_faults(ch);
  code.delete();
  march_c_minus(code, short_region());
  load_program(code);
  last = code.size() - 1;
  original = code[last];
  poison = bare_word(OPC_LOOP_END);

  // Find the error of the program with its END replaced
  reference.store[last] = poison;
  if (reference.check()) fail("the reference accepts the program without its END");
  code_bits = reference.chk_err;
  check_error = (32'h1 << 16) | (32'(code_bits[4]) << 13) | (32'(reference.chk_pc) << 4) |
      32'(code_bits[3:0]);
  reference.store[last] = original;
  note($sformatf("a write first leaves ERROR %08h", check_error));
  wait_fuse_load();
  meet_select_access();

  for (int k = -6; k <= 10; k++) begin
    for (int kind = 0; kind < 2; kind++) begin
      longint edge_cycle;
      bit apb_first;
      string what = (kind == 0) ? "PROG_WDATA3" : "HANG";
      clear_flags();
      reg_write(REG_PROG_ADDR, 32'(last));
      for (int w = 0; w < 3; w++) reg_write(REG_PROG_WDATA0 + 16'(4 * w), poison[32*w+:32]);
      meet_arm(1);
      meet_phase(300 + 700 * kind);
      edge_cycle = meet_cycle_at(meet_scan_edge($time));
      fork
        if (kind == 0) meet_tap_access(2, REG_PROG_WDATA3, poison[127:96]);
        else meet_tap_access(2, REG_HANG, 32'd4000);
        begin
          meet_wait_cycle(edge_cycle + k - 1);
          meet_apb(1, REG_CTRL, 32'h1);
        end
      join
      wait_idle(100_000);
      expect_equal(meet_apb_err, 0, $sformatf("PSLVERR of START against %s at %0d", what, k));
      reg_read(REG_STATUS, status);
      reg_read(REG_ERROR, error_bits);
      reg_read(REG_PROG_ADDR, value);
      if (meet_tap_status == 0) begin

        // Expect the write to have gone first
        apb_first = 0;
        if (kind == 0) begin
          expect_equal(status[4:0], 5'b10000, $sformatf("STATUS after %s first at %0d", what, k));
          expect_equal(error_bits, check_error, $sformatf("ERROR after %s first at %0d", what, k));
          expect_equal(value, last + 1, $sformatf("PROG_ADDR after %s first at %0d", what, k));
          meet_read_word(last, word);
          if (word != poison) fail($sformatf("pc %0d after %s first at %0d", last, what, k));
          for (int ch = 0; ch < CHANNELS; ch++) begin
            longint unsigned commands;
            `AQ_GET(ch, commands, array.commands())
            expect_equal(commands, 0, $sformatf("ch%0d commands after a failed check", ch));
          end
          meet_disarm();
          put_word(last, original);
        end else begin
          expect_equal(status[4:0], 5'b01000, $sformatf("STATUS after %s first at %0d", what, k));
          expect_equal(error_bits, 0, $sformatf("ERROR after %s first at %0d", what, k));
          reg_read(REG_HANG, value);
          expect_equal(value, 4000, $sformatf("HANG after %s first at %0d", what, k));
          meet_results();
          reg_write(REG_HANG, 32'(c.hang_limit));
        end
      end else if (meet_tap_status == 1) begin

        // Expect START to have gone first and the write to be refused
        apb_first = 1;
        expect_equal(status[4:0], 5'b01000, $sformatf("STATUS after START first at %0d", k));
        expect_equal(error_bits, (kind == 0) ? (32'h1 << 19) : (32'h1 << 18), $sformatf(
                     "ERROR after START first against %s at %0d", what, k));
        if (kind == 0) begin
          expect_equal(value, last, $sformatf("PROG_ADDR after a refused %s at %0d", what, k));
          meet_results();
          meet_read_word(last, word);
          if (word != original)
            fail($sformatf("pc %0d changed by a refused write at %0d", last, k));
        end else begin
          reg_read(REG_HANG, value);
          expect_equal(value, c.hang_limit, $sformatf("HANG after a refused write at %0d", k));
          meet_results();
        end
      end else begin
        fail($sformatf("TAP status %0d of the %s write at %0d", meet_tap_status, what, k));
        continue;
      end
      expect_equal(meet_cycle_at(meet_op_edge), edge_cycle, "predicted cycle of the TAP edge");
      firsts[kind][apb_first]++;
      if (!apb_first && int'(meet_apb_take - edge_cycle) < flip[kind])
        flip[kind] = int'(meet_apb_take - edge_cycle);
      if (apb_first && int'(meet_apb_take - edge_cycle) > flip[kind])
        fail($sformatf(
             "%s: START first at offset %0d after the write first at %0d",
             what,
             meet_apb_take - edge_cycle,
             flip[kind]
             ));
      if (meet_apb_take - edge_cycle <= 1 && !apb_first)
        fail($sformatf(
             "%s: START taken %0d cycles after the TAP edge went second",
             what,
             meet_apb_take - edge_cycle
             ));
      if (meet_apb_take - edge_cycle >= 6 && apb_first)
        fail($sformatf(
             "%s: START taken %0d cycles after the TAP edge went first",
             what,
             meet_apb_take - edge_cycle
             ));
    end
  end
  for (int kind = 0; kind < 2; kind++)
    note($sformatf(
         "%s: START first %0d times, the write first %0d times, from offset %0d",
         (kind == 0) ? "PROG_WDATA3" : "HANG",
         firsts[kind][1],
         firsts[kind][0],
         flip[kind]
         ));
  for (int kind = 0; kind < 2; kind++)
    if (firsts[kind][0] == 0 || firsts[kind][1] == 0)
      fail("the sweep did not cross from START first to the write first");
endtask

// START with ABORT in one write, and a TAP ABORT against an APB START
task automatic test_meet_start_abort();
  tb_cfg_t c = default_cfg();
  logic [31:0] value;
  logic [31:0] status;
  longint unsigned idle_commands;
  longint unsigned after_commands;
  longint started;
  longint check_after;
  longint by;

  configure(c);
  clear_arrays();
  for (int ch = 0; ch < CHANNELS; ch++) inject_march_faults(ch);
  long_check_program(code, 3);
  load_program(code);
  wait_fuse_load();
  clear_flags();

  // Write START and ABORT together while idle
  note("START and ABORT in one write while idle");
  idle_commands = 0;
  for (int ch = 0; ch < CHANNELS; ch++) begin
    longint unsigned commands;
    `AQ_GET(ch, commands, array.commands())
    idle_commands += commands;
  end
  meet_busy_at.delete();
  meet_trace = 1;
  reg_write(REG_CTRL, 32'h3);
  repeat (300) @(posedge clk);
  meet_trace = 0;
  foreach (meet_busy_at[t]) if (meet_busy_at[t]) fail($sformatf("o_busy in cycle %0d", t));
  after_commands = 0;
  for (int ch = 0; ch < CHANNELS; ch++) begin
    longint unsigned commands;
    `AQ_GET(ch, commands, array.commands())
    after_commands += commands;
  end
  expect_equal(after_commands, idle_commands, "commands after START with ABORT while idle");
  reg_read(REG_STATUS, value);
  expect_equal(value, 0, "STATUS after START with ABORT while idle");
  expect_flags(0, 0, "after START with ABORT while idle");

  // Expect the next test to run to its end
  note("a test after it, measuring the check");
  start_test();
  started = cycle - 1;
  measure_check(started, check_after, by);
  note($sformatf("check ended between %0d and %0d cycles after START", check_after, by));
  run_and_check(400_000);
  expect_flags(0, 4'b0001, "after the test that followed");

  // Write START and ABORT together while running
  note("START and ABORT in one write while running");
  clear_flags();
  start_test();
  do reg_read(REG_STATUS, value); while (value[1:0] != 2'd2 && value[2]);
  repeat (300) @(posedge clk);
  reg_write(REG_CTRL, 32'h3);
  wait_idle(100_000);
  reg_read(REG_STATUS, value);
  expect_equal(value[4:0], 5'b01000, "STATUS after START with ABORT while running");
  expect_flags(0, 4'b0001, "after START with ABORT while running");
  reg_read(REG_CHAN_ENDED, value);
  expect_equal(value[CHANNELS-1:0], cfg.chan_enable, "CHAN_ENDED after START with ABORT");
  meet_results(int'(CH_ABORTED));
  start_test();
  run_and_check(400_000);

  // Move an APB START across a TAP ABORT
  meet_select_access();
  meet_order_reset();
  for (int k = -6; k <= 10; k++) begin
    longint edge_cycle;
    int aborted = 0;
    int done = 0;
    clear_flags();
    meet_arm(1);
    meet_phase(300);
    edge_cycle = meet_cycle_at(meet_scan_edge($time));
    fork
      meet_tap_access(2, REG_CTRL, 32'h2);
      begin
        meet_wait_cycle(edge_cycle + k - 1);
        meet_apb(1, REG_CTRL, 32'h1);
      end
    join
    wait_idle(400_000);
    expect_equal(meet_tap_status, 0, $sformatf("TAP status of ABORT at %0d", k));
    expect_equal(meet_apb_err, 0, $sformatf("PSLVERR of START at %0d", k));
    reg_read(REG_STATUS, value);
    expect_equal(value[4:0], 5'b01000, $sformatf("STATUS with ABORT at %0d", k));
    expect_flags(0, 4'b0001, $sformatf("with ABORT at %0d", k));
    reg_read(REG_CHAN_ENDED, value);
    expect_equal(value[CHANNELS-1:0], cfg.chan_enable, $sformatf("CHAN_ENDED at %0d", k));
    repeat (20) @(posedge clk);
    for (int ch = 0; ch < CHANNELS; ch++) begin
      reg_read(chan_reg(ch, CH_STATUS), value);
      if (value[2:0] == CH_ABORTED) aborted++;
      else if (value[2:0] == CH_DONE) done++;
    end
    if (aborted == CHANNELS) begin

      // Expect the ABORT to have met the check, so no channel issued more than its closing PREA
      meet_results(int'(CH_ABORTED));
      for (int ch = 0; ch < CHANNELS; ch++) begin
        longint unsigned commands;
        longint unsigned preas;
        `AQ_GET(ch, commands, array.commands())
        `AQ_GET(ch, preas, array.preas)
        if (check_after > 40 && (commands != preas || preas > 1))
          fail(
              $sformatf(
              "ch%0d: %0d commands, %0d of them PREA, after ABORT in the check", ch, commands, preas
              ));
      end
      meet_check_order("START against ABORT", meet_apb_take, edge_cycle, 1);
    end else if (done == CHANNELS) begin
      meet_results();
      meet_check_order("START against ABORT", meet_apb_take, edge_cycle, 0);
    end else begin
      fail($sformatf("ABORT at %0d: %0d channels aborted and %0d done", k, aborted, done));
    end
  end
  note($sformatf(
       "START first %0d times, ABORT first %0d times, ABORT first from offset %0d",
       meet_apb_first_count,
       meet_tap_first_count,
       meet_flip
       ));
endtask

// ABORT or CHAN_ABORT of channel 0 in each cycle around the closing PREA
// The stated boundary is P <= h + max(0, tRP - 2), with P the PREADY cycle of the write and h
// the handshake cycle of the closing PREA of that run. The array model keeps the cycle at whose
// rising edge it saw the handshake, which is h + 1.
task automatic meet_abort_sweep(int t_rp, bit whole);
  tb_cfg_t c = default_cfg();
  logic [31:0] status;
  logic [31:0] value;
  longint started;
  longint first = 1 << 30;
  longint final_prea = -(1 << 30);
  int slack = (t_rp > 2) ? t_rp - 2 : 0;
  int aborted_count[CHANNELS];
  int done_count[CHANNELS];
  string what = whole ? "ABORT" : "CHAN_ABORT of ch0";

  c.t_rp = t_rp;
  configure(c);
  clear_arrays();
  for (int ch = 0; ch < CHANNELS; ch++) begin
    inject_march_faults(ch);
    aborted_count[ch] = 0;
    done_count[ch] = 0;
  end
  code.delete();
  march_c_minus(code, short_region());
  load_program(code);

  // Find the closing PREA of each channel in a run to the end
  start_test();
  started = cycle - 1;
  wait_not_busy(100_000, status);
  for (int ch = 0; ch < CHANNELS; ch++) begin
    longint prea;
    if (!whole && ch != 0) continue;
    `AQ_GET(ch, prea, array.last_prea)
    if (prea - 1 - started < first) first = prea - 1 - started;
    if (prea - 1 - started > final_prea) final_prea = prea - 1 - started;
  end
  meet_results();
  note($sformatf(
       "tRP %0d: closing PREA %0d to %0d cycles after the PREADY cycle of START",
       t_rp,
       first,
       final_prea
       ));

  for (longint offset = first - 8; offset <= final_prea + slack + 6; offset++) begin
    longint ready;
    clear_flags();
    start_test();
    started = cycle - 1;
    meet_wait_cycle(started + offset - 4);
    if (whole) meet_apb(1, REG_CTRL, 32'h2);
    else meet_apb(1, REG_CHAN_ABORT, 32'h1);
    ready = meet_ready;
    wait_idle(100_000);
    repeat (20) @(posedge clk);
    expect_flags(0, 4'b0001, $sformatf("after %s at offset %0d", what, ready - started));
    reg_read(REG_CHAN_ENDED, value);
    expect_equal(value[CHANNELS-1:0], cfg.chan_enable, "CHAN_ENDED");
    for (int ch = 0; ch < CHANNELS; ch++) begin
      longint prea;
      bit aborted;
      `AQ_GET(ch, prea, array.last_prea)
      aborted = (whole || ch == 0) && ready <= prea - 1 + slack;
      if (aborted) begin
        if (whole || ch == 0) aborted_count[ch]++;
      end else if (whole || ch == 0) done_count[ch]++;
      reg_read(chan_reg(ch, CH_STATUS), value);
      if (int'(value[2:0]) != (aborted ? int'(CH_ABORTED) : int'(CH_DONE)))
        fail($sformatf(
             "%s, tRP %0d: ch%0d state %0d with P - h = %0d, expected %s",
             what,
             t_rp,
             ch,
             value[2:0],
             ready - (prea - 1),
             aborted ? "aborted" : "done"
             ));
      check_channel(ch, int'(value[2:0]));
    end
    check_gfail();
    expect_closed();
  end
  for (int ch = 0; ch < CHANNELS; ch++) begin
    if (!whole && ch != 0) continue;
    note($sformatf(
         "%s, tRP %0d: ch%0d aborted %0d times, done %0d times",
         what,
         t_rp,
         ch,
         aborted_count[ch],
         done_count[ch]
         ));
    if (aborted_count[ch] == 0 || done_count[ch] == 0)
      fail($sformatf("ch%0d: the sweep did not cross the boundary", ch));
  end
endtask

// CHAN_ABORT of channel 0 around the end of a test that closes with a pause and no PREA
// A channel must end aborted for P <= h, with h the handshake of its last PREA, and may end
// either way for a later P.
task automatic meet_abort_pause_end();
  tb_cfg_t c = default_cfg();
  logic [31:0] status;
  logic [31:0] value;
  longint started;
  longint last;
  longint final_command;
  longint offsets[$];
  int aborted_count = 0;
  int done_count = 0;
  int late_aborted = 0;

  configure(c);
  clear_arrays();
  for (int ch = 0; ch < CHANNELS; ch++) begin
    inject_march_faults(ch);
    `AQ_ON_CHANNEL(ch, array.pauses_expected = 1)
  end
  code.delete();
  march_c_minus(code, short_region());
  void'(code.pop_back());
  pause(code, 200);
  finish(code);
  load_program(code);

  // Find the pause PREA, the last command of channel 0
  start_test();
  started = cycle - 1;
  wait_not_busy(100_000, status);
  `AQ_GET(0, last, array.last_prea)
  `AQ_GET(0, final_command, array.last_command)
  if (final_command != last) fail("the last command of ch0 is not the PREA of its pause");
  last = last - 1 - started;
  meet_results();
  note($sformatf("pause PREA of ch0 %0d cycles after the PREADY cycle of START", last));
  for (longint offset = last - 8; offset <= last + 8; offset++) offsets.push_back(offset);
  for (longint offset = last + 24; offset <= last + 264; offset += 16) offsets.push_back(offset);

  foreach (offsets[n]) begin
    longint ready;
    longint prea;
    clear_flags();
    start_test();
    started = cycle - 1;
    meet_wait_cycle(started + offsets[n] - 4);
    meet_apb(1, REG_CHAN_ABORT, 32'h1);
    ready = meet_ready;
    wait_idle(100_000);
    repeat (20) @(posedge clk);
    expect_flags(0, 4'b0001, "after CHAN_ABORT around the pause");
    `AQ_GET(0, prea, array.last_prea)
    reg_read(chan_reg(0, CH_STATUS), value);
    if (value[2:0] == CH_ABORTED) begin
      aborted_count++;
      if (ready > prea - 1) late_aborted++;
    end else if (value[2:0] == CH_DONE) begin
      done_count++;
      if (ready <= prea - 1)
        fail($sformatf(
             "ch0 ended done with CHAN_ABORT %0d cycles before its last PREA", prea - 1 - ready));
    end else fail($sformatf("ch0 state %0d after CHAN_ABORT around the pause", value[2:0]));
    for (int ch = 0; ch < CHANNELS; ch++)
    check_channel(ch, (ch == 0) ? int'(value[2:0]) : int'(CH_DONE));
    check_gfail();
    expect_closed();
  end
  for (int ch = 0; ch < CHANNELS; ch++) `AQ_ON_CHANNEL(ch, array.pauses_expected = 0)
  note($sformatf(
       "pause at the end: ch0 aborted %0d times (%0d after its last PREA), done %0d times",
       aborted_count,
       late_aborted,
       done_count
       ));
  if (aborted_count == 0 || done_count == 0) fail("the sweep did not cross the end of the pause");
endtask

task automatic test_meet_abort_at_end();
  meet_abort_sweep(6, 0);
  meet_abort_sweep(6, 1);
  meet_abort_sweep(2, 0);
  meet_abort_pause_end();
endtask

// Locked writes by APB in each cycle around the end of a test
task automatic test_meet_lock_at_end();
  tb_cfg_t c = default_cfg();
  logic [31:0] value;
  logic [31:0] status;
  insn_word_t word;
  insn_word_t spare_word;
  logic [95:0] held;
  longint started;
  longint length;
  int refused_count = 0;
  int taken_count = 0;
  int spare_pc = 400;
  string names[3] = '{"HANG", "PROG_WDATA0", "PROG_WDATA3"};

  configure(c);
  clear_arrays();
  for (int ch = 0; ch < CHANNELS; ch++) inject_march_faults(ch);
  code.delete();
  march_c_minus(code, short_region());
  load_program(code);
  meet_write_word(spare_pc, meet_word(spare_pc));

  // Measure the test from the PREADY cycle of START to the first idle cycle
  start_test();
  started = cycle - 1;
  wait_not_busy(100_000, status);
  length = idle_from - started;
  note($sformatf("o_busy falls %0d cycles after the PREADY cycle of START", length));
  meet_results();

  for (int d = -8; d <= 6; d++) begin
    for (int kind = 0; kind < 3; kind++) begin
      logic [15:0] addr;
      logic [31:0] old_value;
      logic [31:0] new_value = 32'h0000_0F00 | 32'((d + 8) * 3 + kind);
      longint written;
      bit refused;
      addr = (kind == 0) ? REG_HANG : (kind == 1) ? REG_PROG_WDATA0 : REG_PROG_WDATA3;
      clear_flags();
      meet_read_word(spare_pc, spare_word);
      for (int w = 0; w < 3; w++) begin
        reg_read(REG_PROG_WDATA0 + 16'(4 * w), value);
        held[32*w+:32] = value;
      end
      reg_write(REG_PROG_ADDR, 32'(spare_pc));
      reg_read(addr, old_value);
      meet_busy_at.delete();
      meet_trace = 1;
      start_test();
      started = cycle - 1;
      meet_wait_cycle(started + length + d - 2);
      meet_apb(1, addr, new_value);
      written = meet_ready - 2;
      wait_idle(100_000);
      meet_trace = 0;
      if (!meet_busy_at.exists(written)) begin
        fail($sformatf("no o_busy sample for cycle %0d", written));
        continue;
      end
      refused = meet_busy_at[written];
      if (refused) refused_count++;
      else taken_count++;
      expect_equal(
          meet_apb_err, refused, $sformatf(
          "PSLVERR of %s performed %0d cycles before idle", names[kind], idle_from - written));
      reg_read(REG_ERROR, value);
      expect_equal(
          value, refused ? ((kind == 0) ? 32'h1 << 18 : 32'h1 << 19) : 32'h0, $sformatf(
          "ERROR after %s performed %0d cycles before idle", names[kind], idle_from - written));
      if (kind < 2) begin
        reg_read(addr, value);
        expect_equal(value, refused ? old_value : new_value, $sformatf(
                     "%s performed %0d cycles before idle", names[kind], idle_from - written));
      end else begin
        reg_read(REG_PROG_ADDR, value);
        expect_equal(
            value, refused ? spare_pc : spare_pc + 1, $sformatf(
            "PROG_ADDR after PROG_WDATA3 performed %0d cycles before idle", idle_from - written));
        meet_read_word(spare_pc, word);
        if (refused ? (word != spare_word) : (word != {new_value, held}))
          fail($sformatf(
               "pc %0d holds %h after PROG_WDATA3 performed %0d cycles before idle",
               spare_pc,
               word,
               idle_from - written
               ));
      end
      meet_results();
      if (kind == 0) reg_write(REG_HANG, 32'(c.hang_limit));
    end
  end
  note($sformatf("%0d writes refused, %0d taken", refused_count, taken_count));
  if (refused_count == 0 || taken_count == 0) fail("the sweep did not cross the end of the test");
endtask

// Sort a write-one-to-clear by the cycle it was performed in, against the first idle cycle
// The event cycle is the last busy cycle, so a clear performed up to it loses and a clear
// performed in the first idle cycle or later wins.
task automatic meet_irq_rule(string what, bit seen, longint written, longint idle,
                             inout int same_cycle_set, inout int same_cycle_clear);
  if (seen) meet_set_count++;
  else meet_clear_count++;
  if (written <= idle - 1 && !seen)
    fail($sformatf(
         "%s: cleared by a write performed %0d cycles before the first idle cycle",
         what,
         idle - written
         ));
  if (written >= idle && seen)
    fail($sformatf(
         "%s: still set after a write performed %0d cycles after the first idle cycle",
         what,
         written - idle
         ));
  if (written == idle) begin
    if (seen) same_cycle_set++;
    else same_cycle_clear++;
  end
endtask

// Require clears that lost and clears that won in one sweep
task automatic meet_irq_crossed(string what);
  note($sformatf("%s: set after %0d clears, cleared by %0d", what, meet_set_count, meet_clear_count
       ));
  if (meet_set_count == 0 || meet_clear_count == 0)
    fail($sformatf("%s: the sweep did not cross the event", what));
  meet_set_count   = 0;
  meet_clear_count = 0;
endtask

// IRQ_STATUS.ERROR shares the event cycle of ERROR.CHECK_FAIL, the last busy cycle
task automatic meet_irq_error_rule(string what, bit seen, longint written, longint idle);
  if (written <= idle - 1 && !seen)
    fail($sformatf(
         "%s: IRQ_STATUS.ERROR cleared by a write %0d cycles before the first idle cycle",
         what,
         idle - written
         ));
  if (written >= idle && seen)
    fail($sformatf(
         "%s: IRQ_STATUS.ERROR set after a write %0d cycles after the first idle cycle",
         what,
         written - idle
         ));
endtask

// Interrupt status clears in the cycles of the events that set them
task automatic test_meet_irq_clear();
  tb_cfg_t c = default_cfg();
  logic [31:0] value;
  logic [31:0] status;
  insn_word_t original;
  logic [4:0] code_bits;
  logic [31:0] check_error;
  longint started;
  longint length;
  longint written;
  int last;
  int same_set[3] = '{0, 0, 0};
  int same_clear[3] = '{0, 0, 0};
  string names[3] = '{"CHECK_FAIL", "TEST_DONE", "REPAIR_DONE"};

  configure(c);
  clear_arrays();
  for (int ch = 0; ch < CHANNELS; ch++) inject_march_faults(ch);
  code.delete();
  march_c_minus(code, short_region());
  load_program(code);
  last = code.size() - 1;
  original = code[last];
  wait_fuse_load();
  reg_write(REG_IRQ_ENABLE, 32'hF);

  // Sweep across the end of a failing check
  note("CHECK_FAIL and ERROR against the end of a failing check");
  put_word(last, bare_word(OPC_LOOP_END));
  if (reference.check()) fail("the reference accepts the program without its END");
  code_bits = reference.chk_err;
  check_error = (32'h1 << 16) | (32'(code_bits[4]) << 13) | (32'(reference.chk_pc) << 4) |
      32'(code_bits[3:0]);
  clear_flags();
  start_test(0);
  started = cycle - 1;
  wait_idle(100_000);
  length = idle_from - started;
  note($sformatf("the check fails %0d cycles after the PREADY cycle of START", length));
  for (int d = -6; d <= 5; d++) begin
    clear_flags();
    start_test(0);
    started = cycle - 1;
    meet_wait_cycle(started + length + d - 2);
    meet_apb(1, REG_IRQ_STATUS, 32'hA);
    written = meet_ready - 2;
    wait_idle(100_000);
    reg_read(REG_STATUS, status);
    expect_equal(status[4:0], 5'b10000, "STATUS after the failing check");
    reg_read(REG_ERROR, value);
    expect_equal(value, check_error, "ERROR after the failing check");
    reg_read(REG_IRQ_STATUS, value);
    meet_irq_rule("CHECK_FAIL", value[1], written, idle_from, same_set[0], same_clear[0]);
    meet_irq_error_rule("CHECK_FAIL", value[3], written, idle_from);
    expect_equal(irq, value[3:0] != 0, "o_irq against IRQ_STATUS");
  end
  meet_irq_crossed("CHECK_FAIL");
  put_word(last, original);

  // Sweep across the end of a passing test
  note("TEST_DONE against the end of a test");
  clear_flags();
  start_test();
  started = cycle - 1;
  wait_not_busy(100_000, status);
  length = idle_from - started;
  meet_results();
  for (int d = -6; d <= 5; d++) begin
    clear_flags();
    start_test();
    started = cycle - 1;
    meet_wait_cycle(started + length + d - 2);
    meet_apb(1, REG_IRQ_STATUS, 32'h1);
    written = meet_ready - 2;
    wait_idle(100_000);
    reg_read(REG_STATUS, status);
    expect_equal(status[4:0], 5'b01000, "STATUS after the test");
    reg_read(REG_IRQ_STATUS, value);
    expect_equal(value[3:1], 0, "IRQ_STATUS bits other than TEST_DONE");
    meet_irq_rule("TEST_DONE", value[0], written, idle_from, same_set[1], same_clear[1]);
    expect_equal(irq, value[0], "o_irq against IRQ_STATUS.TEST_DONE");
    meet_results();
  end
  meet_irq_crossed("TEST_DONE");

  // Sweep across the end of a soft repair of the last test
  // The first command merges the allocation and the later ones do not, so the second one is
  // measured.
  note("REPAIR_DONE against the end of a soft repair");
  for (int run = 0; run < 2; run++) begin
    clear_flags();
    reg_write(REG_CTRL, 32'h8);
    started = cycle - 1;
    wait_repair(status);
    expect_equal(status[11:8], REP_OK, "soft repair after the test");
  end
  length = idle_from - started;
  note($sformatf("the repair command ends %0d cycles after its PREADY cycle", length));
  for (int d = -6; d <= 5; d++) begin
    clear_flags();
    reg_write(REG_CTRL, 32'h8);
    started = cycle - 1;
    meet_wait_cycle(started + length + d - 2);
    meet_apb(1, REG_IRQ_STATUS, 32'h4);
    written = meet_ready - 2;
    wait_repair(status);
    expect_equal(status[11:8], REP_OK, "STATUS.REP_ERR");
    reg_read(REG_ERROR, value);
    expect_equal(value, 0, "ERROR after the soft repair");
    reg_read(REG_IRQ_STATUS, value);
    expect_equal({value[3], value[1:0]}, 0, "IRQ_STATUS bits other than REPAIR_DONE");
    meet_irq_rule("REPAIR_DONE", value[2], written, idle_from, same_set[2], same_clear[2]);
    expect_equal(irq, value[2], "o_irq against IRQ_STATUS.REPAIR_DONE");
  end
  meet_irq_crossed("REPAIR_DONE");
  for (int i = 0; i < 3; i++)
    note($sformatf(
         "%s with the clear in the first idle cycle: set %0d times, clear %0d times",
         names[i],
         same_set[i],
         same_clear[i]
         ));

  // Clear ERROR in the CTRL write that a refusal sets again
  note("ERROR_CLEAR in a refused write");
  code.delete();
  march_c_minus(code, full_region());
  load_program(code);
  clear_flags();
  start_test();
  reg_write(REG_CTRL, 32'h1, 1);
  reg_write(REG_TIMING1, 32'h9, 1);
  reg_write(REG_IRQ_STATUS, 32'hF);
  expect_flags((32'h1 << 17) | (32'h1 << 18), 0, "after a refused START and a refused write");
  reg_write(REG_CTRL, 32'h5, 1);
  expect_flags(32'h1 << 17, 0, "after START with ERROR_CLEAR, START_REFUSED set before");
  reg_write(REG_CTRL, 32'h4);
  expect_flags(0, 0, "after ERROR_CLEAR while busy");
  reg_write(REG_CTRL, 32'h5, 1);
  expect_flags(32'h1 << 17, 4'b1000, "after START with ERROR_CLEAR, START_REFUSED clear before");
  reg_write(REG_IRQ_STATUS, 32'hF);
  reg_write(REG_CTRL, 32'hC, 1);
  expect_flags(32'h1 << 18, 4'b1000, "after SOFT_REPAIR with ERROR_CLEAR while busy");
  repeat (2) @(posedge clk);
  expect_equal(irq, 1, "o_irq with IRQ_STATUS.ERROR set");
  if (!busy) fail("the test ended before the refusals were checked");
  reg_write(REG_IRQ_STATUS, 32'hF);
  wait_idle(200_000);
  meet_results();
  reg_write(REG_IRQ_ENABLE, 32'h0);
endtask

// SOFT_REPAIR written in each cycle around the end of a test, from a blank part each time
task automatic meet_repair_faults();
  stuck_cell(0, 0, 5, 1, 4, 0);
  stuck_cell(0, 0, 9, 1, 9, 1);
  stuck_cell(0, 1, 7, 6, 2, 1);
  stuck_cell(1, 1, 4, 6, 11, 0);
  stuck_cell(1, 1, 8, 6, 12, 1);
  stuck_cell(CHANNELS - 1, 0, 12, 3, 3, 1);
endtask

task automatic test_meet_repair_at_end();
  tb_cfg_t c = default_cfg();
  logic [31:0] status;
  logic [31:0] value;
  longint started;
  longint length;
  int refused_count = 0;
  int taken_count = 0;

  // Measure the test from the PREADY cycle of START to the first idle cycle
  prepare(c);
  meet_repair_faults();
  load_march(c.banks_m1);
  start_test();
  started = cycle - 1;
  wait_not_busy(200_000, status);
  length = idle_from - started;
  note($sformatf("o_busy falls %0d cycles after the PREADY cycle of START", length));

  for (int d = -5; d <= 3; d++) begin
    longint written;
    bit refused;
    int unsigned shifts_before[CHANNELS];
    engine_reset();
    prepare(c);
    meet_repair_faults();
    load_march(c.banks_m1);
    for (int ch = 0; ch < CHANNELS; ch++) `AQ_GET(ch, shifts_before[ch], chain.shifts)
    meet_busy_at.delete();
    meet_trace = 1;
    start_repair_test();
    started = cycle - 1;
    meet_wait_cycle(started + length + d - 2);
    meet_apb(1, REG_CTRL, 32'h8);
    written = meet_ready - 2;
    wait_idle(200_000);
    meet_trace = 0;
    if (!meet_busy_at.exists(written)) begin
      fail($sformatf("no o_busy sample for cycle %0d", written));
      continue;
    end
    refused = meet_busy_at[written];
    note($sformatf(
         "SOFT_REPAIR performed %0d cycles before the first idle cycle, %s",
         meet_first_idle(
             started
         ) - written,
         refused ? "refused" : "taken"
         ));
    expect_equal(meet_apb_err, refused, "PSLVERR of SOFT_REPAIR");
    if (refused) begin
      refused_count++;
      reg_read(REG_ERROR, value);
      expect_equal(value, 32'h1 << 18, "ERROR after a refused SOFT_REPAIR");
      reg_read(REG_STATUS, value);
      expect_equal(value[5], 0, "STATUS.REPAIR_DONE after a refused SOFT_REPAIR");
      meet_results();
      for (int ch = 0; ch < CHANNELS; ch++) check_analysis(ch);
      reg_write(REG_CTRL, 32'h4);
      soft_repair();
    end else begin
      taken_count++;
      wait_repair(status);
      expect_equal(status[11:8], REP_OK, "STATUS.REP_ERR of SOFT_REPAIR at the end of the test");
      reg_read(REG_ERROR, value);
      expect_equal(value, 0, "ERROR after SOFT_REPAIR at the end of the test");
      meet_results();
      for (int ch = 0; ch < CHANNELS; ch++) check_analysis(ch);
      merge_model();
      for (int ch = 0; ch < CHANNELS; ch++) begin
        int unsigned shifts;
        `AQ_GET(ch, shifts, chain.shifts)
        expect_equal(shifts - shifts_before[ch], 2 * REP_CHAIN_LEN, $sformatf(
                     "ch%0d chain shifts", ch));
      end
      check_records();
    end
  end
  note($sformatf("SOFT_REPAIR refused %0d times, taken %0d times", refused_count, taken_count));
  if (refused_count == 0 || taken_count == 0) fail("the sweep did not cross the end of the test");
endtask

// The access is taken exactly when its request is still high at the first clk edge after its
// TCK edge, so TRST must fall after that edge for the access to be performed
task automatic meet_trst_rule(string what, longint tap_edge, longint offset_ps, bit performed);
  longint first_edge = meet_edge_at(meet_cycle_at(tap_edge) + 1);
  longint trst_time = tap_edge + offset_ps;
  bit too_close = meet_edge_distance(trst_time) < MEET_MARGIN_PS;
  if (too_close || tap_edge == first_edge - longint'(CLK_PERIOD)) begin
    meet_unjudged++;
    return;
  end
  meet_judged++;
  if (trst_time > first_edge && !performed)
    fail($sformatf(
         "%s: access lost with TRST %0d ps after the first clk edge past its TCK edge",
         what,
         trst_time - first_edge
         ));
  if (trst_time < first_edge && performed)
    fail($sformatf(
         "%s: access performed with TRST %0d ps before the first clk edge past its TCK edge",
         what,
         first_edge - trst_time
         ));
endtask

// TRST against one TAP access, then the access state that the TAP and the registers show
// The access is a PROG_WDATA3 write or a PROG_RDATA3 read at pc, and PROG_ADDR tells whether it
// was performed. TRST falls offset_ps from the rising TCK edge that leaves Update-DR.
task automatic meet_trst_access(int kind, int pc, longint offset_ps, output bit performed);
  logic [49:0] captured;
  logic [159:0] shifted;
  logic [31:0] status_word;
  logic [31:0] value;
  insn_word_t old_word;
  insn_word_t new_word;
  logic [95:0] held;
  logic [31:0] new_value = 32'h3C00_0000 | 32'(pc);
  longint edge_time;

  if (kind == 0) begin
    meet_read_word(pc, old_word);
    for (int w = 0; w < 3; w++) begin
      reg_read(REG_PROG_WDATA0 + 16'(4 * w), value);
      held[32*w+:32] = value;
    end
  end
  reg_write(REG_PROG_ADDR, 32'(pc));
  meet_select_access();
  if (kind == 0) meet_scan_to_update(2, REG_PROG_WDATA3, new_value, captured);
  else meet_scan_to_update(1, REG_PROG_RDATA0 + 16'd12, 32'h0, captured);
  edge_time = $time + longint'(jtag.tck_half_ps);
  fork
    meet_leave_update();
    begin
      #(longint'(jtag.tck_half_ps) + offset_ps);
      jtag.task_trst_n = 0;
      jtag.drive();
    end
  join

  // Hold TRST with TCK stopped, then leave reset through Test-Logic-Reset
  #(4 * longint'(jtag.tck_half_ps));
  if (jtag_bus.tdo !== 1'b0 || jtag_bus.tdo_en !== 1'b0) fail("TDO or its enable not 0 in TRST");
  jtag.task_trst_n = 1;
  jtag.drive();
  jtag.free_run(5, 1);
  jtag.idle(2);
  repeat (64) @(posedge clk);

  // Expect a clean TAP: status DONE, nothing in flight, no overrun, clk ready
  jtag.ir_scan(TAP_STATUS, value);
  jtag.dr_scan('0, 32, shifted);
  status_word = shifted[31:0];
  expect_equal(status_word[4:0], 5'b10000, $sformatf(
               "STATUS instruction bits 4 to 0 after TRST at %0d ps", offset_ps));
  expect_equal(status_word[15:8], BUILD_CODE, "STATUS instruction build code");
  expect_equal(status_word[31:16], 0, "STATUS instruction bits 31 to 16");
  meet_select_access();
  meet_scan_to_update(0, 16'h0, 32'h0, captured);
  meet_leave_update();
  expect_equal(captured, 0, $sformatf("REG_ACCESS capture after TRST at %0d ps", offset_ps));

  // Tell from PROG_ADDR and the store whether the access was performed, and performed whole
  reg_read(REG_PROG_ADDR, value);
  if (value != pc && value != pc + 1)
    fail($sformatf(
         "PROG_ADDR %0d after TRST at %0d ps, expected %0d or %0d", value, offset_ps, pc, pc + 1));
  performed = value == pc + 1;
  if (kind == 0) begin
    meet_read_word(pc, new_word);
    if (performed ? (new_word != {new_value, held}) : (new_word != old_word))
      fail($sformatf(
           "pc %0d holds %h after TRST at %0d ps with PROG_ADDR %0d", pc, new_word, offset_ps, value
           ));
  end
  if (offset_ps < 0 && performed)
    fail($sformatf("access performed although TRST fell %0d ps before its edge", -offset_ps));
  if (offset_ps >= 5 * longint'(CLK_PERIOD) && !performed)
    fail($sformatf("access lost although TRST fell %0d ps after its edge", offset_ps));
  meet_trst_rule("idle engine", edge_time, offset_ps, performed);

  // Expect the next access to answer with its own result
  reg_write(REG_PROG_ADDR, 32'(pc + 7));
  meet_tap_access(1, REG_PROG_ADDR, 32'h0);
  expect_equal(meet_tap_status, 0, "TAP status of the first access after TRST");
  expect_equal(meet_tap_data, pc + 7, "TAP read of PROG_ADDR after TRST");
  expect_equal(meet_tap_addr, REG_PROG_ADDR, "address of the first access after TRST");
endtask

// TRST across a TAP access while the engine is idle
task automatic test_meet_trst_access();
  tb_cfg_t c = default_cfg();
  int index = 0;
  configure(c);
  for (int pc = 100; pc < 200; pc++) meet_write_word(pc, meet_word(pc));
  for (int pc = 300; pc < 360; pc++) meet_write_word(pc, meet_word(pc));
  for (int kind = 0; kind < 2; kind++) begin
    for (int sub = 0; sub < 2; sub++) begin
      int flip = 1000;
      int performed_count = 0;
      for (int step = -3; step <= 9; step++) begin
        bit performed;
        longint offset = longint'(step) * longint'(CLK_PERIOD) + longint'(sub) * 1042;
        meet_trst_access(kind, (kind == 0) ? 300 + index : 100 + index, offset, performed);
        index++;
        if (performed) begin
          performed_count++;
          if (step < flip) flip = step;
        end else if (step > flip) begin
          fail($sformatf(
               "%s lost with TRST %0d clk cycles after the edge, performed at %0d",
               (kind == 0) ? "write" : "read",
               step,
               flip
               ));
        end
      end
      note($sformatf(
           "%s, sub-phase %0d ps: performed %0d times, from %0d clk cycles after the edge, %0d judged, %0d too close",
           (kind == 0) ? "PROG_WDATA3 write" : "PROG_RDATA3 read",
           sub * 1042,
           performed_count,
           flip,
           meet_judged,
           meet_unjudged
           ));
      meet_judged   = 0;
      meet_unjudged = 0;
    end
  end
endtask

// TRST across TAP accesses while a test runs, which must end with all its results
task automatic test_meet_trst_test();
  tb_cfg_t c = default_cfg();
  logic [31:0] value;
  logic [31:0] irq_enable = 0;
  int index = 0;
  int tests = 0;
  bit running = 0;

  c.row_bits = 6;
  c.col_bits = 4;
  configure(c);
  clear_arrays();
  for (int ch = 0; ch < CHANNELS; ch++) inject_march_faults(ch);
  for (int pc = 100; pc < 200; pc++) meet_write_word(pc, meet_word(pc));
  code.delete();
  march_c_minus(code, full_region());
  load_program(code);
  reg_write(REG_IRQ_ENABLE, 32'h0);

  for (int kind = 0; kind < 2; kind++) begin
    for (int step = -3; step <= 9; step++) begin
      longint offset = longint'(step) * longint'(CLK_PERIOD) + longint'(index % 3) * 695;
      logic [49:0] captured;
      logic [159:0] shifted;
      logic [31:0] new_enable = 32'((index % 15) + 1);
      bit performed;
      int pc = 100 + index;
      longint tap_edge;
      index++;

      // Keep a test running
      reg_read(REG_STATUS, value);
      if (!value[2]) begin
        if (running) begin
          meet_results();
          tests++;
        end
        start_test();
        running = 1;
      end
      if (new_enable == irq_enable) new_enable = ~irq_enable & 32'hF;

      // Interrupt the access with TRST
      reg_write(REG_PROG_ADDR, 32'(pc));
      meet_select_access();
      if (kind == 0) meet_scan_to_update(1, REG_PROG_RDATA0 + 16'd12, 32'h0, captured);
      else meet_scan_to_update(2, REG_IRQ_ENABLE, new_enable, captured);
      fork
        meet_leave_update();
        begin
          #(longint'(jtag.tck_half_ps) + offset);
          jtag.task_trst_n = 0;
          jtag.drive();
        end
      join
      tap_edge = meet_tap_edge;
      #(4 * longint'(jtag.tck_half_ps));
      jtag.task_trst_n = 1;
      jtag.drive();
      jtag.free_run(5, 1);
      jtag.idle(2);
      repeat (64) @(posedge clk);
      meet_select_access();
      meet_scan_to_update(0, 16'h0, 32'h0, captured);
      meet_leave_update();
      expect_equal(captured, 0, $sformatf(
                   "REG_ACCESS capture after TRST at %0d ps in a test", offset));

      // Read back what the access left
      // A PROG_RDATA read waits for cycles without fetches, so it is given time to finish.
      if (kind == 0) begin
        repeat (300) @(posedge clk);
        reg_read(REG_PROG_ADDR, value);
        if (value != pc && value != pc + 1)
          fail($sformatf(
               "PROG_ADDR %0d after TRST at %0d ps, expected %0d or %0d", value, offset, pc, pc + 1
               ));
        performed = value == pc + 1;
      end else begin
        reg_read(REG_IRQ_ENABLE, value);
        if (value != new_enable && value != irq_enable)
          fail($sformatf(
               "IRQ_ENABLE %h after TRST at %0d ps, expected %h or %h",
               value,
               offset,
               irq_enable,
               new_enable
               ));
        performed  = value == new_enable;
        irq_enable = value;
      end
      if (offset < 0 && performed)
        fail($sformatf("access performed although TRST fell %0d ps before its edge", -offset));
      if (offset >= 5 * longint'(CLK_PERIOD) && !performed)
        fail($sformatf("access lost although TRST fell %0d ps after its edge", offset));
      meet_trst_rule("running test", tap_edge, offset, performed);

      // Expect the next access to answer with its own result
      meet_tap_access(1, REG_IRQ_ENABLE, 32'h0);
      expect_equal(meet_tap_status, 0, "TAP status of the first access after TRST");
      expect_equal(meet_tap_data, irq_enable, "TAP read of IRQ_ENABLE after TRST");
    end
  end

  // Expect the last test to end with every result
  wait_idle(400_000);
  meet_results();
  tests++;
  note($sformatf(
       "%0d tests ran through %0d TRST pulses, %0d judged, %0d too close",
       tests,
       index,
       meet_judged,
       meet_unjudged
       ));
  if (meet_judged == 0) fail("no TRST pulse was judged against the first clk edge");
  meet_judged   = 0;
  meet_unjudged = 0;
  reg_read(REG_GEOMETRY, value);
  expect_equal(value, geometry_word(c), "GEOMETRY kept through TRST");
  reg_read(REG_TIMING0, value);
  expect_equal(value, 32'h0204_0202, "TIMING0 kept through TRST");
  reg_read(REG_IRQ_ENABLE, value);
  expect_equal(value, irq_enable, "IRQ_ENABLE kept through TRST");
  if (tests < 2) fail("the TRST pulses did not span two tests");
  reg_write(REG_IRQ_ENABLE, 32'h0);
endtask

// rst_n across a TAP access, which is performed at most once and never after the reset
task automatic test_meet_rst_tap();
  tb_cfg_t c = default_cfg();
  logic [31:0] value;
  logic [31:0] id_value = {8'(BANKS), 8'(DATA_W), 8'(CHANNELS), BUILD_CODE};
  logic [49:0] captured;
  insn_word_t sentinel = meet_word(0);
  insn_word_t word;
  int index = 0;
  int steps[$] = {-3, -2, -1, 0, 1, 2, 3, 4, 5, 6, 8, 10, 14, 20, 28, 40, 56, 80, 120};
  int sample_steps[$] = {-3, 0, 1, 2, 3, 4, 6, 8, 9, 10, 11, 16, 40, 80};
  int holds[2] = '{8, 200};

  configure(c);
  meet_write_word(0, sentinel);
  meet_write_word(1, meet_word(1));
  for (int pc = 300; pc < 340; pc++) meet_write_word(pc, meet_word(pc));
  meet_select_access();

  for (int kind = 0; kind < 2; kind++) begin
    int not_ready = 0;
    int done = 0;
    int performed_count = 0;
    foreach (steps[n]) begin
      int step = steps[n];
      longint offset = longint'(step) * longint'(CLK_PERIOD) + longint'(index % 2) * 1042;
      int pc = 300 + index;
      logic [31:0] new_value = 32'h6E00_0000 | 32'(pc);
      insn_word_t old_word;
      logic [95:0] held;
      bit performed = 0;
      bit predicted;
      int answer;
      longint tap_edge;
      index++;
      if (kind == 0) begin
        meet_read_word(pc, old_word);
        for (int w = 0; w < 3; w++) begin
          held[32*w+:32] = 32'h0100_0000 * (w + 1) | 32'(pc);
          reg_write(REG_PROG_WDATA0 + 16'(4 * w), held[32*w+:32]);
        end
      end
      reg_write(REG_PROG_ADDR, 32'(pc));
      if (kind == 0) meet_scan_to_update(2, REG_PROG_WDATA3, new_value, captured);
      else meet_scan_to_update(1, REG_ID, 32'h0, captured);

      // Keep TCK running, so that the TAP sees an acknowledge that comes before the reset
      fork
        begin
          meet_leave_update();
          jtag.idle(18);
        end
        begin
          #(longint'(jtag.tck_half_ps) + offset);
          rst_n = 0;
          repeat (8) @(posedge clk);
          #1;
          rst_n = 1;
        end
      join
      tap_edge = meet_tap_edge;

      // Expect NOT_READY, or DONE for an access answered before the reset
      meet_tap_poll(meet_tap_status, meet_tap_data, meet_tap_addr);
      if (meet_tap_status == 2) not_ready++;
      else if (meet_tap_status == 0) done++;
      else
        fail($sformatf("TAP status %0d of an access met by rst_n at %0d ps", meet_tap_status, offset
             ));
      if (offset <= -2 * longint'(CLK_PERIOD))
        expect_equal(meet_tap_status, 2, $sformatf(
                     "TAP status with rst_n %0d ps before the edge", -offset));

      // Expect the answer that the TCK edges around the acknowledge and the reset give
      answer = meet_rst_answer(tap_edge, (kind == 0) ? 5 : 4, tap_edge + offset, predicted);
      if (answer >= 0) meet_judged++;
      else meet_unjudged++;
      if (answer >= 0)
        expect_equal(meet_tap_status, (answer == 1) ? 0 : 2, $sformatf(
                     "TAP status with rst_n at %0d ps", offset));

      // Expect the read data with DONE, 0 with NOT_READY and after a write, and the address
      expect_equal(meet_tap_data, (kind == 1 && meet_tap_status == 0) ? id_value : 0, $sformatf(
                   "TAP data with status %0d, rst_n at %0d ps", meet_tap_status, offset));
      expect_equal(meet_tap_addr, (kind == 0) ? REG_PROG_WDATA3 : REG_ID, $sformatf(
                   "TAP address with status %0d, rst_n at %0d ps", meet_tap_status, offset));

      // Expect reset values, the sentinel kept and the access performed at most once
      reg_read(REG_PROG_ADDR, value);
      expect_equal(value, 0, "PROG_ADDR after rst_n");
      reg_read(REG_PROG_WDATA0, value);
      expect_equal(value, 0, "PROG_WDATA0 after rst_n");
      reg_read(REG_STATUS, value);
      expect_equal(value, 0, "STATUS after rst_n");
      reg_read(REG_ERROR, value);
      expect_equal(value, 0, "ERROR after rst_n");
      meet_read_word(0, word);
      if (word != sentinel) fail($sformatf("pc 0 holds %h after rst_n at %0d ps", word, offset));
      if (kind == 0) begin
        meet_read_word(pc, word);
        if (word == {new_value, held}) performed = 1;
        else if (word != old_word)
          fail($sformatf("pc %0d holds %h after rst_n at %0d ps", pc, word, offset));
        if (meet_tap_status == 0 && !performed)
          fail($sformatf("write answered DONE but not performed, rst_n at %0d ps", offset));
        if (offset <= -2 * longint'(CLK_PERIOD) && performed)
          fail($sformatf("write performed with rst_n %0d ps before its edge", -offset));
        if (answer >= 0 && performed != predicted)
          fail($sformatf("write %s with rst_n at %0d ps", performed ? "performed" : "lost", offset
               ));
      end
      if (performed) performed_count++;

      // Expect STATUS bit [4] set long after the reset, and the next access served at once
      meet_status_capture(value);
      if (!value[4]) fail($sformatf("STATUS bit [4] still 0 long after rst_n at %0d ps", offset));
      meet_tap_access(1, REG_ID, 32'h0);
      expect_equal(meet_tap_status, 0, $sformatf(
                   "TAP status of the first access after rst_n at %0d ps", offset));
      expect_equal(meet_tap_data, id_value, "TAP read of ID after rst_n");
      meet_write_word(0, sentinel);
    end
    if (not_ready == 0 || done == 0) fail("the sweep did not reach both answers");
    note($sformatf(
         "%s met by rst_n: %0d NOT_READY, %0d DONE, %0d performed, %0d judged, %0d too close",
         (kind == 0) ? "PROG_WDATA3 write" : "ID read",
         not_ready,
         done,
         performed_count,
         meet_judged,
         meet_unjudged
         ));
    meet_judged   = 0;
    meet_unjudged = 0;
  end

  // Sample STATUS bit [4] while resets of 8 and 200 cycles meet an ID read
  foreach (holds[m]) begin
    int not_ready = 0;
    int done = 0;
    int ready_judged  [2] = '{0, 0};
    foreach (sample_steps[n]) begin
      longint offset = longint'(sample_steps[n]) * longint'(CLK_PERIOD) +
          longint'(index % 2) * 1042;
      longint times[$];
      logic [4:0] samples[$];
      logic [31:0] ir_captured;
      longint tap_edge;
      bit predicted;
      int answer;
      int access_status;
      int hold = holds[m];
      index++;
      meet_scan_to_update(1, REG_ID, 32'h0, captured);
      fork
        begin
          meet_leave_update();
          jtag.ir_scan(TAP_STATUS, ir_captured);
          meet_status_samples(24, times, samples);
        end
        begin
          #(longint'(jtag.tck_half_ps) + offset);
          rst_n = 0;
          repeat (hold) @(posedge clk);
          #1;
          rst_n = 1;
        end
      join
      tap_edge = meet_tap_edge;

      // Expect 0 in reset and up to H6, and 1 once the crossing must be ready again
      foreach (samples[i]) begin
        int want = meet_ready_bit(times[i], tap_edge, tap_edge + offset, hold);
        if (want < 0) continue;
        ready_judged[want]++;
        if (samples[i][4] != want)
          fail($sformatf(
               "STATUS bit [4] %0d at %0d ps, expected %0d, rst_n at %0d ps for %0d cycles",
               samples[i][4],
               times[i] - tap_edge,
               want,
               offset,
               hold
               ));
      end

      // Expect the answer of the read in STATUS [1:0] and its data in REG_ACCESS
      meet_tap_status = int'(samples[samples.size()-1][1:0]);
      if (meet_tap_status == 2) not_ready++;
      else if (meet_tap_status == 0) done++;
      else
        fail($sformatf(
             "STATUS [1:0] %0d at the last sample, rst_n at %0d ps", meet_tap_status, offset));
      answer = meet_rst_answer(tap_edge, 4, tap_edge + offset, predicted);
      if (answer >= 0)
        expect_equal(meet_tap_status, (answer == 1) ? 0 : 2, $sformatf(
                     "STATUS [1:0] with rst_n at %0d ps for %0d cycles", offset, hold));
      meet_select_access();
      meet_tap_poll(access_status, meet_tap_data, meet_tap_addr);
      expect_equal(access_status, meet_tap_status, "REG_ACCESS status against STATUS [1:0]");
      expect_equal(meet_tap_data, (meet_tap_status == 0) ? id_value : 0, $sformatf(
                   "TAP data with status %0d, rst_n at %0d ps", meet_tap_status, offset));
      expect_equal(meet_tap_addr, REG_ID, "TAP address of the ID read");
      meet_tap_access(1, REG_ID, 32'h0);
      expect_equal(meet_tap_status, 0, $sformatf(
                   "TAP status of the first access after rst_n at %0d ps", offset));
      expect_equal(meet_tap_data, id_value, "TAP read of ID after rst_n");
    end
    note($sformatf(
         "ID read met by rst_n for %0d cycles: %0d NOT_READY, %0d DONE, STATUS bit [4] judged 0 in %0d and 1 in %0d captures",
         holds[m],
         not_ready,
         done,
         ready_judged[0],
         ready_judged[1]
         ));
    if (ready_judged[1] == 0) fail("no STATUS capture judged after the crossing was ready");
    if (holds[m] > 100 && ready_judged[0] == 0) fail("no STATUS capture judged in the reset");
  end

  // Reset clk after an access has answered DONE, with the TAP idle
  note("rst_n after a completed TAP access");
  meet_tap_access(1, REG_ID, 32'h0);
  expect_equal(meet_tap_status, 0, "TAP status of the ID read before rst_n");
  expect_equal(meet_tap_data, id_value, "TAP read of ID before rst_n");
  meet_tap_poll(meet_tap_status, meet_tap_data, meet_tap_addr);
  expect_equal(meet_tap_status, 0, "captured status of the completed read, polled again");
  #1;
  rst_n = 0;
  repeat (8) @(posedge clk);
  #1;
  rst_n = 1;
  jtag.idle(40);
  meet_tap_poll(meet_tap_status, meet_tap_data, meet_tap_addr);
  note($sformatf(
       "capture after rst_n: status %0d, data %08h, address %04h",
       meet_tap_status,
       meet_tap_data,
       meet_tap_addr
       ));
  expect_equal(meet_tap_status, 0, "captured status of a read completed before rst_n");
  expect_equal(meet_tap_data, id_value, "captured data of a read completed before rst_n");
  expect_equal(meet_tap_addr, REG_ID, "captured address of a read completed before rst_n");
  wait_fuse_load();

  // Write through the TAP while clk is held in reset
  note("TAP write during a long rst_n");
  #1;
  rst_n = 0;
  repeat (40) @(posedge clk);
  meet_tap_access(2, REG_PROG_WDATA3, 32'h0BAD_0BAD);
  expect_equal(meet_tap_status, 2, "TAP status of a write while clk is in reset");
  meet_tap_access(1, REG_ID, 32'h0);
  expect_equal(meet_tap_status, 2, "TAP status of a read while clk is in reset");
  #1;
  rst_n = 1;
  repeat (200) @(posedge clk);
  meet_read_word(0, word);
  if (word != sentinel) fail($sformatf("pc 0 holds %h after a TAP write in reset", word));
  meet_read_word(1, word);
  if (word != meet_word(1)) fail($sformatf("pc 1 holds %h after a TAP write in reset", word));
  reg_read(REG_PROG_ADDR, value);
  expect_equal(value, 2, "PROG_ADDR after the two word reads");
  wait_fuse_load();
endtask

// Channel errors in the same cycle, and in two cycles with a clear between them
task automatic test_meet_chan_errors();
  tb_cfg_t c = default_cfg();
  logic [31:0] value;
  longint last[CHANNELS];
  longint waited;

  c.rd_timeout = 64;
  configure(c);
  code.delete();
  march_c_minus(code, full_region());
  load_program(code);

  // Drop the same read on every channel, so that all time out within a few cycles
  note("every channel loses read 100");
  clear_arrays();
  for (int ch = 0; ch < CHANNELS; ch++) begin
    inject_march_faults(ch);
    `AQ_ON_CHANNEL(ch, array.drop_reads = '{100})
  end
  clear_flags();
  start_test();
  wait_idle(300_000);
  repeat (20) @(posedge clk);
  for (int ch = 0; ch < CHANNELS; ch++) begin
    check_channel(ch, int'(CH_ERROR));
    `AQ_GET(ch, last[ch], array.last_command)
    note($sformatf("ch%0d last command in cycle %0d", ch, last[ch]));
  end
  check_gfail();
  expect_flags(32'h1 << 20, 4'b1001, "after all channels timed out together");
  reg_read(REG_CHAN_ENDED, value);
  expect_equal(value[CHANNELS-1:0], cfg.chan_enable, "CHAN_ENDED after the timeouts");

  // Clear between the error of ch0 and that of the last channel
  note($sformatf("ch0 loses read 100 and ch%0d read 1200, cleared between", CHANNELS - 1));
  clear_arrays();
  for (int ch = 0; ch < CHANNELS; ch++) inject_march_faults(ch);
  `AQ_ON_CHANNEL(0, array.drop_reads = '{100})
  `AQ_ON_CHANNEL(CHANNELS - 1, array.drop_reads = '{1200})
  clear_flags();
  start_test();
  waited = cycle;
  do reg_read(REG_STATUS, value); while (value[1:0] != 2'd2 && cycle - waited < 100_000);
  do
    reg_read(chan_reg(0, CH_STATUS), value);
  while (value[2:0] == CH_RUNNING && cycle - waited < 100_000);
  expect_equal(value[2:0], CH_ERROR, "ch0 state after its timeout");
  repeat (20) @(posedge clk);
  expect_flags(32'h1 << 20, 4'b1000, "after the first channel error");
  clear_flags();
  expect_flags(0, 0, "after the clear between the two errors");
  reg_read(chan_reg(CHANNELS - 1, CH_STATUS), value);
  expect_equal(value[2:0], CH_RUNNING, "last channel still running at the clear");
  wait_idle(300_000);
  repeat (20) @(posedge clk);
  for (int ch = 0; ch < CHANNELS; ch++)
    check_channel(ch, (ch == 0 || ch == CHANNELS - 1) ? int'(CH_ERROR) : int'(CH_DONE));
  check_gfail();
  expect_flags(32'h1 << 20, 4'b1001, "after the second channel error");
  clear_arrays();
endtask

// rst_n against one APB write, falling just after the rising edge of cycle setup + step
// With PREADY in cycle setup + n without a reset, L1 begins cycle setup + step + 1. For a step
// of n - 2 or less PREADY would begin at L2 or later, so the write must end with PSLVERR and is
// not performed again after the reset. From step n - 1 on PREADY begins at L1 or earlier, and it
// must not be cut off.
task automatic meet_rst_write(int kind, int step, int ready_after, output bit cut);
  logic [31:0] value;
  logic [95:0] held;
  insn_word_t old_word;
  insn_word_t word;
  insn_word_t blank_head;
  longint setup;
  int pc = 50 + step;
  logic [31:0] new_value = 32'h5E00_0000 | 32'(step);

  wait_fuse_load();
  if (kind == 0) begin
    meet_write_word(0, meet_word(0));
    meet_read_word(pc, old_word);
    for (int w = 0; w < 3; w++) begin
      held[32*w+:32] = 32'h0200_0000 * (w + 1) | 32'(step);
      reg_write(REG_PROG_WDATA0 + 16'(4 * w), held[32*w+:32]);
    end
    reg_write(REG_PROG_ADDR, 32'(pc));
  end else begin
    clear_flags();
    meet_arm(1);
  end
  @(posedge clk);
  #1;
  setup = cycle;
  fork
    if (kind == 0) meet_apb(1, REG_PROG_WDATA3, new_value);
    else meet_apb(1, REG_CTRL, 32'h1);
    begin
      meet_wait_cycle(setup + step);
      rst_n = 0;
      repeat (8) @(posedge clk);
      #1;
      rst_n = 1;
    end
  join
  expect_equal(meet_setup, setup, "APB setup cycle");
  repeat (40) @(posedge clk);

  // A transfer whose PREADY would fall at L2 or later is cut off
  cut = meet_apb_err;
  if (step <= ready_after - 2 && !cut)
    fail($sformatf(
         "%s not cut off with rst_n at step %0d", (kind == 0) ? "PROG_WDATA3" : "START", step));
  if (step >= ready_after - 1 && cut)
    fail($sformatf(
         "%s cut off with rst_n at step %0d", (kind == 0) ? "PROG_WDATA3" : "START", step));

  if (kind == 0) begin
    reg_read(REG_PROG_ADDR, value);
    expect_equal(value, 0, $sformatf("PROG_ADDR after rst_n at step %0d", step));
    meet_read_word(0, word);
    if (word != meet_word(0))
      fail($sformatf("pc 0 holds %h with rst_n at step %0d", word, step));
    meet_read_word(pc, word);
    if (word != {new_value, held} && (!cut || word != old_word))
      fail($sformatf("pc %0d holds %h with rst_n at step %0d", pc, word, step));
  end else begin
    reg_read(REG_ERROR, value);
    expect_equal(value, 0, $sformatf("ERROR after START with rst_n at step %0d", step));
    reg_read(REG_STATUS, value);
    expect_equal(value, 0, $sformatf("STATUS after START with rst_n at step %0d", step));
    for (int ch = 0; ch < CHANNELS; ch++) begin
      longint unsigned commands;
      `AQ_GET(ch, commands, array.commands())
      expect_equal(commands, 0, $sformatf("ch%0d commands of a START cut by rst_n", ch));
    end
  end
endtask

// rst_n during APB writes of the program window and of START
task automatic test_meet_rst_apb();
  tb_cfg_t c = default_cfg();
  bit cut;
  int ready_after[2];
  configure(c);
  for (int pc = 50; pc < 62; pc++) meet_write_word(pc, meet_word(pc));
  code.delete();
  march_c_minus(code, short_region());

  // Measure the PREADY cycle of each write without a reset
  reg_write(REG_PROG_ADDR, 32'd61);
  meet_apb(1, REG_PROG_WDATA3, 32'h0);
  ready_after[0] = int'(meet_ready - meet_setup);
  meet_apb(1, REG_CTRL, 32'h0);
  ready_after[1] = int'(meet_ready - meet_setup);
  note($sformatf(
       "PREADY %0d cycles after the setup of PROG_WDATA3, %0d after that of CTRL",
       ready_after[0],
       ready_after[1]
       ));

  for (int kind = 0; kind < 2; kind++) begin
    int cut_off = 0;
    for (int step = 0; step <= 7; step++) begin
      configure(c);
      if (kind == 1) load_program(code);
      meet_rst_write(kind, step, ready_after[kind], cut);
      if (cut) cut_off++;
    end
    note($sformatf(
         "%s cut off by rst_n in %0d of 8 runs", (kind == 0) ? "PROG_WDATA3" : "START", cut_off));
  end

  // Expect a normal test after the resets
  configure(c);
  clear_arrays();
  for (int ch = 0; ch < CHANNELS; ch++) inject_march_faults(ch);
  load_program(code);
  start_test();
  run_and_check(100_000);
endtask

task automatic run_meet_test(string name, output bit found);
  meet_found = 1;
  fork
    begin
      case (name)
        "meet_prog_ports": test_meet_prog_ports();
        "meet_window_ports": test_meet_window_ports();
        "meet_start_write": test_meet_start_write();
        "meet_start_abort": test_meet_start_abort();
        "meet_abort_at_end": test_meet_abort_at_end();
        "meet_lock_at_end": test_meet_lock_at_end();
        "meet_irq_clear": test_meet_irq_clear();
        "meet_repair_at_end": test_meet_repair_at_end();
        "meet_trst_access": test_meet_trst_access();
        "meet_trst_test": test_meet_trst_test();
        "meet_rst_tap": test_meet_rst_tap();
        "meet_rst_apb": test_meet_rst_apb();
        "meet_chan_errors": test_meet_chan_errors();
        default: meet_found = 0;
      endcase
    end
    begin
      repeat (MEET_WATCHDOG) @(posedge clk);
      fail($sformatf("watchdog: %s did not end within %0d cycles", name, MEET_WATCHDOG));
    end
  join_any
  disable fork;
  found = meet_found;
endtask
