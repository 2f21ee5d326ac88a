// Channel dispatcher bench

module tb_disp;
  import aq_pkg::*;

  localparam int unsigned LATENCY = 3 + CH_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  cfg_t cfg;
  logic start;
  logic abort;
  logic [CHANNELS-1:0] chan_abort;
  logic [CHANNELS-1:0] ch_start;
  logic [CHANNELS-1:0] ch_abort;
  logic [CHANNELS-1:0] ch_isolate;
  logic [CHANNELS-1:0] ch_adv_en;
  logic [CHANNELS-1:0] ch_room;
  logic [CHANNELS-1:0] ch_blocked;
  logic [CHANNELS-1:0] ch_pausing;
  logic [CHANNELS-1:0] ch_ana_done;
  ch_state_e [CHANNELS-1:0] ch_state;
  logic [CHANNELS-1:0][POP_W-1:0] ch_pop;
  logic busy;
  logic done;
  logic [CNT_W-1:0] gfail;

  // Channel model state
  int end_at[CHANNELS];
  int ana_delay[CHANNELS];
  int ana_count[CHANNELS];
  int abort_count[CHANNELS];
  int abort_delay[CHANNELS];
  logic [CHANNELS-1:0] port_valid;
  int cycle = 0;

  // Reference hang counters
  int hang_ref[CHANNELS];
  logic [CHANNELS-1:0] isolate_ref;
  logic [CHANNELS-1:0] members_ref;
  logic [CHANNELS-1:0] aborted_ref;

  // Hang results of one test
  int first_isolated[CHANNELS];
  int first_valid_low[CHANNELS];
  int last_held[CHANNELS];
  int hang_bad = 0;

  int passed = 0;
  int failed = 0;

  always #5 clk = ~clk;

  aq_disp u_disp (
      .clk(clk),
      .rst_n(rst_n),
      .i_cfg(cfg),
      .i_start(start),
      .i_abort(abort),
      .i_chan_abort(chan_abort),
      .o_ch_start(ch_start),
      .o_ch_abort(ch_abort),
      .o_ch_isolate(ch_isolate),
      .o_ch_adv_en(ch_adv_en),
      .i_ch_room(ch_room),
      .i_ch_blocked(ch_blocked),
      .i_ch_pausing(ch_pausing),
      .i_ch_ana_done(ch_ana_done),
      .i_ch_state(ch_state),
      .i_ch_pop(ch_pop),
      .o_busy(busy),
      .o_done(done),
      .o_gfail(gfail)
  );

  function automatic void report(input string name, input bit ok, input string detail);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s: %s", name, detail);
    end
  endfunction

  // Advance the channel models by one cycle from what the dispatcher drives
  function automatic void step_channels();
    for (int c = 0; c < CHANNELS; c++) begin
      if (ch_start[c]) begin
        ch_state[c] = CH_RUNNING;
        ch_ana_done[c] = 1'b0;
        ana_count[c] = -1;
        abort_count[c] = -1;
      end else if (ch_state[c] == CH_RUNNING) begin
        if (ch_isolate[c]) begin
          ch_state[c] = CH_HUNG;
        end else if (abort_count[c] == 0) begin
          ch_state[c] = CH_ABORTED;
        end else if (cycle >= end_at[c]) begin
          ch_state[c] = CH_DONE;
        end
        // Close an aborted channel only while its port takes commands
        if (ch_abort[c] && abort_count[c] < 0) abort_count[c] = abort_delay[c];
        if (abort_count[c] > 0 && !ch_blocked[c]) abort_count[c]--;
        if (ch_state[c] != CH_RUNNING) ana_count[c] = ana_delay[c];
      end else if (ana_count[c] > 0) begin
        ana_count[c]--;
      end else if (ana_count[c] == 0) begin
        ch_ana_done[c] = 1'b1;
        ana_count[c]   = -1;
      end
    end
  endfunction

  // Reference hang rule, updated with the inputs of the current cycle
  function automatic void step_hang_reference();
    for (int c = 0; c < CHANNELS; c++) begin
      bit active;
      bit waiting;
      bit aborted;
      int limit;
      active  = (ch_state[c] == CH_RUNNING) && members_ref[c] && !ch_isolate[c];
      waiting = ch_pausing[c] || (cfg.lockstep && !ch_adv_en[c] && ch_room[c]);

      // Take an abort of a member unless it comes with the start pulse
      aborted = ch_abort[c] && members_ref[c] && !ch_start[c];
      limit   = int'(cfg.hang_limit);
      if (limit == 0 && aborted_ref[c]) limit = 4096;
      if (!active) begin
        hang_ref[c] = 0;
      end else if (cfg.hang_limit == 0 && aborted) begin
        hang_ref[c] = 0;
      end else if (waiting) begin
        hang_ref[c]  = hang_ref[c];
        last_held[c] = cycle;
      end else if (ch_blocked[c]) begin
        hang_ref[c]++;
        if (limit != 0 && hang_ref[c] == limit) isolate_ref[c] = 1'b1;
      end else begin
        hang_ref[c] = 0;
      end
      if (aborted) aborted_ref[c] = 1'b1;
    end
  endfunction

  // Step the channel models at every falling edge
  // Withdraw the modelled port valids in the cycle after o_ch_isolate, as the scheduler does
  task automatic next_cycle();
    logic [CHANNELS-1:0] isolated;
    isolated = ch_isolate;
    @(negedge clk);
    cycle++;
    port_valid = port_valid & ~isolated;
    step_channels();
  endtask

  task automatic start_test(input logic [CHANNELS-1:0] enable);
    cfg.chan_enable = enable;
    start = 1'b1;
    next_cycle();
    start = 1'b0;
    foreach (hang_ref[c]) hang_ref[c] = 0;
    isolate_ref = '0;
    members_ref = enable;
    aborted_ref = '0;
    port_valid  = enable;
  endtask

  // ---------------------------------------------------------------------------

  task automatic start_and_done(input int rounds);
    int bad_start = 0;
    int bad_done = 0;
    $display("Start, busy and done under the enable mask");
    for (int r = 0; r < rounds; r++) begin
      logic [CHANNELS-1:0] enable;
      logic [CHANNELS-1:0] started;
      int finished_at;
      int done_at;
      int done_pulses;
      enable = (r == 0) ? '0 : CHANNELS'({$urandom, $urandom});
      started = '0;
      finished_at = -1;
      done_at = -1;
      done_pulses = 0;
      foreach (end_at[c]) begin
        end_at[c] = cycle + 3 + int'($urandom_range(60));
        ana_delay[c] = int'($urandom_range(20));
      end
      start_test(enable);
      for (int t = 0; t < 200; t++) begin
        bit finished;
        finished = 1'b1;
        if (done) begin
          done_pulses++;
          done_at = t;
        end
        if ((ch_start & ~enable) != '0) bad_start++;
        started |= ch_start;
        for (int c = 0; c < CHANNELS; c++) begin
          if (enable[c] && !(started[c] && !ch_start[c] && ch_state[c] != CH_RUNNING &&
                             ch_ana_done[c])) begin
            finished = 1'b0;
          end
        end
        if (finished && finished_at < 0) finished_at = t;
        next_cycle();
      end
      if (started != enable) bad_start++;
      if (done_pulses != 1 || busy || done_at != finished_at + 1) begin
        bad_done++;
        $display("  round %0d: finished at %0d, done at %0d, %0d pulses", r, finished_at, done_at,
                 done_pulses);
      end
      for (int c = 0; c < CHANNELS; c++) begin
        if (!enable[c] && ch_state[c] == CH_RUNNING) bad_start++;
      end
    end
    report("only enabled channels started, once", bad_start == 0, $sformatf("%0d errors", bad_start
           ));
    report("one done pulse, one cycle after every channel and analysis", bad_done == 0, $sformatf(
           "%0d errors", bad_done));
  endtask

  task automatic aborts();
    int bad = 0;
    logic [CHANNELS-1:0] enable = CHANNELS'({$urandom, $urandom}) | 1;
    $display("Aborts");
    foreach (end_at[c]) end_at[c] = cycle + 1000;
    start_test(enable);
    repeat (3) next_cycle();
    for (int t = 0; t < 20; t++) begin
      logic [CHANNELS-1:0] request;
      request = CHANNELS'({$urandom, $urandom});
      chan_abort = request;
      next_cycle();
      chan_abort = '0;
      if (ch_abort != (request & enable)) bad++;
    end
    abort = 1'b1;
    next_cycle();
    abort = 1'b0;
    if (ch_abort != enable) bad++;
    for (int t = 0; t < 100 && busy; t++) begin
      foreach (ana_delay[c]) ana_delay[c] = 2;
      next_cycle();
    end
    report("abort reaches the enabled channels", bad == 0, $sformatf("%0d errors", bad));
    report("aborted test ends", !busy, "still busy");
  endtask

  task automatic lockstep_enable(input int cycles);
    int bad = 0;
    logic [CHANNELS-1:0] enable;
    logic [CHANNELS-1:0] expected;
    $display("Lockstep advance enable");
    cfg.lockstep = 1'b1;
    cfg.hang_limit = '0;
    enable = CHANNELS'({$urandom, $urandom}) | 1;
    foreach (end_at[c]) end_at[c] = cycle + 20 + int'($urandom_range(cycles));
    start_test(enable);
    expected = '1;
    for (int t = 0; t < cycles + 40; t++) begin
      logic [CHANNELS-1:0] active;
      if (ch_adv_en != expected) bad++;
      ch_room = CHANNELS'({$urandom, $urandom}) | CHANNELS'({$urandom, $urandom});
      active  = '0;
      for (int c = 0; c < CHANNELS; c++) begin
        active[c] = (ch_state[c] == CH_RUNNING) && enable[c] && !ch_isolate[c];
      end
      expected = {CHANNELS{((ch_room | ~active) == '1)}};
      next_cycle();
    end
    report("shared enable from every active channel's room", bad == 0, $sformatf(
           "%0d cycles wrong", bad));

    bad = 0;
    cfg.lockstep = 1'b0;
    for (int t = 0; t < 50; t++) begin
      ch_room = CHANNELS'({$urandom, $urandom});
      next_cycle();
      if (ch_adv_en != '1) bad++;
    end
    report("independent mode enables every channel", bad == 0, $sformatf("%0d cycles wrong", bad));
    ch_room = '1;
    while (busy) begin
      foreach (end_at[c]) end_at[c] = 0;
      next_cycle();
    end
  endtask

  // One channel blocked for good, the others blocked in short bursts or pausing
  task automatic hang_independent();
    int bad = 0;
    int blocked_from;
    int isolated_at = -1;
    $display("Hang isolation, independent mode");
    cfg.lockstep   = 1'b0;
    cfg.hang_limit = HANG_W'(50);
    foreach (end_at[c]) end_at[c] = cycle + 100000;
    start_test('1);
    next_cycle();
    blocked_from = cycle;
    for (int t = 0; t < 400; t++) begin
      ch_blocked = '0;
      ch_pausing = '0;
      ch_blocked[2] = 1'b1;
      for (int c = 0; c < CHANNELS; c++) begin
        if (c != 2) ch_blocked[c] = ((t % 50) < 49);
      end
      ch_pausing[0] = 1'b1;
      ch_blocked[0] = 1'b1;
      step_hang_reference();
      next_cycle();
      if (ch_isolate != isolate_ref) bad++;
      if (ch_isolate[2] && isolated_at < 0) isolated_at = cycle;
    end
    ch_blocked = '0;
    ch_pausing = '0;
    report("isolation follows the hang rule", bad == 0, $sformatf("%0d cycles differ", bad));
    report("blocked channel isolated at the limit", isolated_at == blocked_from + 50, $sformatf(
           "isolated at %0d, blocked from %0d", isolated_at, blocked_from));
    report("only the blocked channel isolated", ch_isolate == (CHANNELS'(1) << 2), $sformatf(
           "isolated %b", ch_isolate));
    report("isolated channel reports hung", ch_state[2] == CH_HUNG, "state not hung");
    abort = 1'b1;
    next_cycle();
    abort = 1'b0;
    while (busy) begin
      foreach (ana_delay[c]) ana_delay[c] = 1;
      next_cycle();
    end
    start_test('1);
    next_cycle();
    report("isolation cleared by the next start", ch_isolate == '0, "still isolated");
  endtask

  // Review case: healthy channels wait in lockstep or pause while one port hangs
  task automatic hang_lockstep();
    int bad = 0;
    int fill = 0;
    int enable_back = -1;
    int isolated_at = -1;
    $display("Hang isolation, lockstep mode");
    cfg.lockstep = 1'b1;
    cfg.hang_limit = HANG_W'(40);
    cfg.chan_enable = '1;
    abort = 1'b1;
    next_cycle();
    abort = 1'b0;
    while (busy) begin
      next_cycle();
    end
    foreach (end_at[c]) end_at[c] = cycle + 100000;
    start_test('1);
    next_cycle();
    for (int t = 0; t < 300; t++) begin
      ch_room = '1;
      ch_blocked = '0;
      ch_pausing = '0;

      // Channel 1 fills its FIFO behind a port that never takes a command
      ch_blocked[1] = 1'b1;
      fill++;
      if (fill > 10) ch_room[1] = ch_isolate[1];

      // The others wait for the enable, one of them with a command held
      if (CHANNELS > 3) ch_blocked[3] = !ch_adv_en[3];

      // Channel 0 pauses with its port stalled
      ch_pausing[0] = 1'b1;
      ch_blocked[0] = (t % 7) != 0;

      step_hang_reference();
      next_cycle();
      if (ch_isolate != isolate_ref) bad++;
      if (ch_isolate[1] && isolated_at < 0) isolated_at = cycle;
      if (isolated_at >= 0 && enable_back < 0 && ch_adv_en[0]) enable_back = cycle;
    end
    report("lockstep isolation follows the hang rule", bad == 0, $sformatf("%0d cycles differ", bad
           ));
    report("only the hung channel isolated in lockstep", ch_isolate == CHANNELS'(2), $sformatf(
           "isolated %b", ch_isolate));
    report("group goes on after the isolation",
           isolated_at >= 0 && enable_back >= 0 && enable_back - isolated_at <= 2, $sformatf(
           "isolated at %0d, enable back at %0d", isolated_at, enable_back));

    // A hang limit of 0 never isolates
    ch_blocked = '0;
    ch_pausing = '0;
    abort = 1'b1;
    next_cycle();
    abort = 1'b0;
    while (busy) begin
      next_cycle();
    end
    cfg.hang_limit = '0;
    cfg.lockstep   = 1'b0;
    start_test('1);
    ch_blocked = '1;
    repeat (300) begin
      next_cycle();
    end
    report("hang limit 0 disables isolation", ch_isolate == '0, $sformatf("isolated %b", ch_isolate
           ));
    ch_blocked = '0;
    abort = 1'b1;
    next_cycle();
    abort = 1'b0;
    while (busy) begin
      next_cycle();
    end
  endtask

  // Start a test with every member presenting a command
  task automatic start_hang_test(input logic [CHANNELS-1:0] enable, input int delay);
    foreach (end_at[c]) end_at[c] = cycle + 1000000;
    foreach (abort_delay[c]) abort_delay[c] = delay;
    foreach (first_isolated[c]) first_isolated[c] = -1;
    foreach (first_valid_low[c]) first_valid_low[c] = -1;
    foreach (last_held[c]) last_held[c] = -1;
    start_test(enable);
  endtask

  // Run with the hang reference checked in each cycle
  task automatic run_hang(input int cycles);
    repeat (cycles) begin
      step_hang_reference();
      next_cycle();
      if (ch_isolate != isolate_ref) hang_bad++;
      for (int c = 0; c < CHANNELS; c++) begin
        if (ch_isolate[c] && first_isolated[c] < 0) first_isolated[c] = cycle;
        if (!port_valid[c] && first_valid_low[c] < 0) first_valid_low[c] = cycle;
      end
    end
  endtask

  // Request an abort in this cycle and return the cycle of its o_ch_abort pulse
  task automatic pulse_abort(input bit all, input logic [CHANNELS-1:0] channels,
                             output int pulse_at);
    abort = all;
    chan_abort = channels;
    run_hang(1);
    abort = 1'b0;
    chan_abort = '0;
    pulse_at = cycle;
  endtask

  // Compare the isolation and valids-low cycles of every channel, -1 for never
  function automatic bit isolation_as(input int expected[CHANNELS]);
    int errors = 0;
    for (int c = 0; c < CHANNELS; c++) begin
      int valid_low;
      valid_low = (expected[c] < 0) ? -1 : expected[c] + 1;
      if (first_isolated[c] != expected[c] ||
          (members_ref[c] && first_valid_low[c] != valid_low)) begin
        errors++;
        $display("  ch%0d: isolated in %0d, valids low from %0d, expected %0d and %0d", c,
                 first_isolated[c], first_valid_low[c], expected[c], valid_low);
      end
    end
    return errors == 0;
  endfunction

  task automatic end_hang_test();
    ch_blocked = '0;
    ch_pausing = '0;
    ch_room    = '1;
    foreach (ana_delay[c]) ana_delay[c] = 2;
    foreach (end_at[c]) end_at[c] = 0;
    for (int t = 0; t < 200 && busy; t++) next_cycle();
    if (busy) begin
      hang_bad++;
      $display("  test still busy in cycle %0d", cycle);
    end
  endtask

  // Hang limit 0: no isolation until an abort, then the limit 4096 from the abort pulse P
  task automatic hang_off_abort();
    int expected[CHANNELS];
    int pulse_at;
    int second_at;
    int blocked_at;
    int gap_at;
    int room_back;
    int pause_end;
    bit hung;
    bit held;
    logic [CHANNELS-1:0] members;
    int last = CHANNELS - 1;
    $display("Hang limit 0 with aborts");
    cfg.lockstep   = 1'b0;
    cfg.hang_limit = '0;
    hang_bad       = 0;

    // Block every member past 8,192 cycles, then abort them all
    start_hang_test('1, 3);
    ch_blocked = '1;
    run_hang(8500);
    report("hang limit 0 isolates nothing in 8,500 blocked cycles", ch_isolate == '0, $sformatf(
           "isolated %b", ch_isolate));
    pulse_abort(1'b1, '0, pulse_at);
    report("ABORT reaches every member", ch_abort == '1, $sformatf("abort %b", ch_abort));
    run_hang(4200);
    expected = '{default: pulse_at + 4097};
    report("blocked from before P, isolated in P + 4097", isolation_as(expected), $sformatf(
           "P %0d", pulse_at));
    hung = 1'b1;
    foreach (ch_state[c]) if (ch_state[c] != CH_HUNG) hung = 1'b0;
    report("aborted blocked channels end hung", hung, "state not hung");
    end_hang_test();

    // Start again without an abort
    start_hang_test('1, 3);
    ch_blocked = '1;
    run_hang(8500);
    expected = '{default: -1};
    report("start clears the abort limit", isolation_as(expected), "isolated after a new start");
    end_hang_test();

    // Raise i_ch_blocked in P, P + 1 and P + 2 on channels 0, 1 and 2
    start_hang_test('1, 10);
    run_hang(20);
    pulse_abort(1'b1, '0, pulse_at);
    ch_blocked[0] = 1'b1;
    run_hang(1);
    ch_blocked[1] = 1'b1;
    run_hang(1);
    ch_blocked[2] = 1'b1;
    run_hang(4200);
    expected = '{default: -1};
    expected[0] = pulse_at + 4097;
    expected[1] = pulse_at + 4097;
    expected[2] = pulse_at + 4098;
    report("port blocked from P - 1, P or P + 1", isolation_as(expected), $sformatf(
           "P %0d", pulse_at));
    end_hang_test();

    // Block after the abort, with one free cycle on channel 0
    start_hang_test('1, 200);
    run_hang(20);
    pulse_abort(1'b1, '0, pulse_at);
    run_hang(50);
    ch_blocked = '1;
    blocked_at = cycle - 1;
    run_hang(3000);
    ch_blocked[0] = 1'b0;
    gap_at = cycle;
    run_hang(1);
    ch_blocked[0] = 1'b1;
    run_hang(4200);
    expected = '{default: blocked_at + 4097};
    expected[0] = gap_at + 4097;
    report("blocked after P, isolated in p + 4097, a free cycle restarts", isolation_as(expected),
           $sformatf("P %0d, p %0d, free cycle %0d", pulse_at, blocked_at, gap_at));
    end_hang_test();

    // Abort channels 0 and 1, channel 1 a second time, and the rest later
    start_hang_test('1, 3);
    ch_blocked = '1;
    run_hang(100);
    pulse_abort(1'b0, CHANNELS'(3), pulse_at);
    report("CHAN_ABORT reaches its channels only", ch_abort == CHANNELS'(3), $sformatf(
           "abort %b", ch_abort));
    run_hang(2000);
    pulse_abort(1'b0, CHANNELS'(2), second_at);
    run_hang(4200);
    expected = '{default: -1};
    expected[0] = pulse_at + 4097;
    expected[1] = second_at + 4097;
    report("a second abort restarts the count, channels not aborted go on", isolation_as(expected),
           $sformatf("P %0d and %0d", pulse_at, second_at));
    pulse_abort(1'b1, '0, pulse_at);
    run_hang(4200);
    foreach (expected[c]) if (c > 1) expected[c] = pulse_at + 4097;
    report("a later ABORT isolates the others, isolated ones keep their cycle", isolation_as(
           expected), $sformatf("P %0d", pulse_at));
    end_hang_test();

    // Abort a channel that waits in lockstep and one that pauses
    cfg.lockstep = 1'b1;
    start_hang_test('1, 3);
    ch_blocked[0] = 1'b1;
    ch_blocked[2] = 1'b1;
    run_hang(100);
    ch_room[1] = 1'b0;
    run_hang(50);
    ch_pausing[2] = 1'b1;
    run_hang(50);
    pulse_abort(1'b0, CHANNELS'(5), pulse_at);
    run_hang(200);
    ch_room[1] = 1'b1;
    room_back  = cycle;
    run_hang(500);
    ch_pausing[2] = 1'b0;
    pause_end = cycle - 1;
    run_hang(4200);
    expected = '{default: -1};
    expected[0] = room_back + 4097;
    expected[2] = pause_end + 4097;
    report("abort while waiting or pausing, count from the last held cycle", isolation_as(expected),
           $sformatf("P %0d, held until %0d and %0d", pulse_at, last_held[0], last_held[2]));
    held = (last_held[0] == room_back) && (last_held[2] == pause_end);
    report("bench hold windows", held, $sformatf("stimulus %0d and %0d", room_back, pause_end));
    end_hang_test();
    cfg.lockstep = 1'b0;

    // Abort a channel outside the mask that runs and blocks
    members = '1;
    members[last] = 1'b0;
    start_hang_test(members, 3);
    ch_state[last] = CH_RUNNING;
    ch_blocked = '1;
    run_hang(20);
    pulse_abort(1'b0, CHANNELS'(1) << last, pulse_at);
    report("CHAN_ABORT of a channel outside the mask gives no pulse", ch_abort == '0, $sformatf(
           "abort %b", ch_abort));
    cfg.chan_enable = '1;
    pulse_abort(1'b1, '0, pulse_at);
    run_hang(4200);
    cfg.chan_enable = members;
    expected = '{default: pulse_at + 4097};
    expected[last] = -1;
    report("abort of a channel outside the mask isolates only the members", isolation_as(expected),
           $sformatf("P %0d", pulse_at));
    end_hang_test();

    // Abort pulse in the cycle of i_start, from the test before
    start_hang_test('1, 3);
    ch_blocked = '1;
    run_hang(100);
    abort = 1'b1;
    next_cycle();
    abort = 1'b0;
    report("abort pulse in the start cycle", ch_abort == '1, $sformatf("abort %b", ch_abort));
    start_hang_test('1, 3);
    run_hang(8500);
    expected = '{default: -1};
    report("abort pulse in the start cycle gives no limit", isolation_as(expected),
           "isolated in the new test");
    end_hang_test();

    // Abort pulse with the start pulse, which the channels drop
    abort = 1'b1;
    start_hang_test('1, 3);
    abort = 1'b0;
    report("abort with i_start pulses with the start", ch_abort == '1 && ch_start == '1, $sformatf(
           "abort %b start %b", ch_abort, ch_start));
    ch_blocked = '1;
    run_hang(8500);
    report("abort dropped with the start gives no limit", isolation_as(expected),
           "isolated after a dropped abort");
    end_hang_test();

    // Reset after an abort
    start_hang_test('1, 3);
    ch_blocked = '1;
    run_hang(100);
    pulse_abort(1'b1, '0, pulse_at);
    run_hang(100);
    rst_n = 1'b0;
    repeat (2) next_cycle();
    for (int c = 0; c < CHANNELS; c++) begin
      ch_state[c] = CH_IDLE;
      ch_ana_done[c] = 1'b0;
      ana_count[c] = -1;
    end
    rst_n = 1'b1;
    next_cycle();
    start_hang_test('1, 3);
    run_hang(8500);
    report("reset clears the abort limit", isolation_as(expected), "isolated after a reset");
    end_hang_test();

    // Keep a nonzero limit and its count through an abort
    cfg.hang_limit = HANG_W'(5000);
    start_hang_test('1, 3);
    ch_blocked = '1;
    blocked_at = cycle - 1;
    run_hang(1000);
    pulse_abort(1'b1, '0, pulse_at);
    run_hang(4500);
    expected = '{default: blocked_at + 5001};
    report("abort keeps a nonzero limit and its count", isolation_as(expected), $sformatf(
           "p %0d, P %0d", blocked_at, pulse_at));
    end_hang_test();
    cfg.hang_limit = '0;

    report("hang limit 0 with aborts follows the hang rule", hang_bad == 0, $sformatf(
           "%0d cycles or ends wrong", hang_bad));
  endtask

  // Global failing-bit count against a bench sum, random then a full storm
  task automatic global_count(input longint storm_cycles);
    longint unsigned history[LATENCY+1];
    longint unsigned total = 0;
    int bad = 0;
    int bad_cycle = -1;
    $display("Global failing-bit counter");
    cfg.chan_enable = '0;
    start_test('0);
    foreach (history[i]) history[i] = 0;
    for (longint t = 0; t < 20000 + storm_cycles; t++) begin
      bit storm;
      storm = (t >= 20000);
      for (int c = 0; c < CHANNELS; c++) begin
        ch_pop[c] = storm ? POP_W'(CW_W) : POP_W'($urandom_range(CW_W));
        total += longint'(ch_pop[c]);
      end
      for (int i = LATENCY; i > 0; i--) history[i] = history[i-1];
      history[0] = total;
      @(negedge clk);
      if (gfail != CNT_W'(history[LATENCY-1])) begin
        bad++;
        if (bad_cycle < 0) bad_cycle = int'(t);
      end
      if (t % 1000000 == 999999) $display("  %0d cycles, count %0d", t + 1, gfail);
    end
    ch_pop = '0;
    repeat (LATENCY + 1) @(negedge clk);
    report("global count exact every cycle", bad == 0, $sformatf(
           "%0d cycles wrong, first at %0d", bad, bad_cycle));
    report("global count total", gfail == CNT_W'(total), $sformatf(
           "count %0d, bench sum %0d", gfail, total));
    $display("  %0d failing bits counted, low half wrapped %0d times", total, total >> 32);

    start_test('0);
    repeat (LATENCY + 2) @(negedge clk);
    report("start clears the global count", gfail == '0, $sformatf("count %0d", gfail));
  endtask

  // Full-width popcounts, first one channel at a time, then every channel in every cycle
  task automatic full_width_count(input int cycles);
    longint unsigned history[LATENCY+1];
    longint unsigned total = 0;
    longint unsigned previous;
    int bad = 0;
    int bad_step = 0;
    $display("Global count with full-width popcounts");
    start_test('0);
    foreach (history[i]) history[i] = 0;
    for (int t = 0; t < CHANNELS + cycles; t++) begin
      for (int c = 0; c < CHANNELS; c++) begin
        ch_pop[c] = (t >= CHANNELS || t == c) ? POP_W'(CW_W) : '0;
        total += longint'(ch_pop[c]);
      end
      for (int i = LATENCY; i > 0; i--) history[i] = history[i-1];
      history[0] = total;
      previous   = gfail;
      @(negedge clk);
      if (gfail != CNT_W'(history[LATENCY-1])) bad++;
      if (t >= CHANNELS + LATENCY && gfail - previous != CNT_W'(CHANNELS * CW_W)) bad_step++;
    end
    ch_pop = '0;
    repeat (LATENCY + 1) @(negedge clk);
    report("full-width count exact every cycle", bad == 0, $sformatf("%0d cycles wrong", bad));
    report("full-width count adds every channel's codeword in a cycle", bad_step == 0, $sformatf(
           "%0d cycles with a step other than %0d", bad_step, CHANNELS * CW_W));
    report("full-width count total", gfail == CNT_W'((1 + cycles) * CHANNELS * CW_W), $sformatf(
           "count %0d, expected %0d", gfail, (1 + cycles) * CHANNELS * CW_W));
  endtask

  // Reset in mid-test, then start again
  task automatic reset_checks();
    int bad = 0;
    $display("Reset in mid-test");
    cfg.lockstep   = 1'b1;
    cfg.hang_limit = HANG_W'(10);
    foreach (end_at[c]) end_at[c] = cycle + 100000;
    foreach (ana_delay[c]) ana_delay[c] = 50;
    start_test('1);
    ch_blocked = '1;
    ch_room = '0;
    for (int t = 0; t < 30; t++) begin
      for (int c = 0; c < CHANNELS; c++) ch_pop[c] = POP_W'(CW_W);
      next_cycle();
    end
    if (ch_isolate == '0 || gfail == '0 || !busy) begin
      bad++;
      $display("  before reset: isolate %b count %0d busy %b", ch_isolate, gfail, busy);
    end
    rst_n = 1'b0;
    repeat (2) next_cycle();
    if (busy || done || ch_isolate != '0 || ch_start != '0 || ch_abort != '0 || gfail != '0 ||
        ch_adv_en != '1) begin
      bad++;
      $display("  in reset: busy %b isolate %b count %0d enable %b", busy, ch_isolate, gfail,
               ch_adv_en);
    end
    ch_blocked = '0;
    ch_room = '1;
    ch_pop = '0;
    for (int c = 0; c < CHANNELS; c++) begin
      ch_state[c] = CH_IDLE;
      ch_ana_done[c] = 1'b0;
      ana_count[c] = -1;
    end
    rst_n = 1'b1;
    foreach (end_at[c]) end_at[c] = cycle + 20;
    foreach (ana_delay[c]) ana_delay[c] = 3;
    start_test('1);
    if (ch_start != '1) bad++;
    for (int t = 0; t < 100 && busy; t++) next_cycle();
    if (busy) begin
      bad++;
      $display("  second test still busy");
    end
    report("reset clears the dispatcher, next start works", bad == 0, $sformatf("%0d errors", bad));
  endtask

  initial begin
    int seed = 1;
    longint storm = 0;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    // Cross the 32-bit wrap of the low half in the large build
    storm = (CHANNELS * CW_W >= 1024) ? 64'd4300000 : 64'd200000;
    void'($value$plusargs("storm=%d", storm));
    $display("Dispatcher bench, %0d channels, seed %0d", CHANNELS, seed);

    cfg = '0;
    cfg.chan_enable = '1;
    start = 1'b0;
    abort = 1'b0;
    chan_abort = '0;
    ch_room = '1;
    ch_blocked = '0;
    ch_pausing = '0;
    ch_ana_done = '0;
    ch_pop = '0;
    for (int c = 0; c < CHANNELS; c++) begin
      ch_state[c] = CH_IDLE;
      ana_count[c] = -1;
      abort_count[c] = -1;
      abort_delay[c] = 3;
      end_at[c] = 0;
      ana_delay[c] = 0;
    end
    repeat (4) next_cycle();
    rst_n = 1'b1;
    next_cycle();

    start_and_done(30);
    aborts();
    lockstep_enable(300);
    hang_independent();
    hang_lockstep();
    hang_off_abort();
    reset_checks();
    full_width_count(200);
    global_count(storm);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "disp bench failed");
    $finish;
  end

endmodule
