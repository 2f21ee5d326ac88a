// Comparator unit testbench

module tb_cmp;
  import aq_pkg::*;
  import aq_unit_pkg::*;

  localparam int unsigned WORDS = 128;
  localparam int unsigned CYCLE_LIMIT = 200000;

  typedef enum int unsigned {
    FAULT_NONE = 0,
    FAULT_DROP = 1,
    FAULT_MISTAG = 2,
    FAULT_TIMEOUT = 3
  } error_kind_e;

  typedef struct {
    string       name;
    int unsigned reread;
    int unsigned latency;
    int unsigned timeout;
    int unsigned reads;
    int unsigned issue_pct;
    int unsigned stall_pct;
    int unsigned late_pct;
    int unsigned late_max;
    int unsigned dummy_pct;
    int unsigned unclassed_pct;
    int unsigned pair_pct;
    int unsigned stable_pct;
    int unsigned intermittent_pct;
    int unsigned flip_pct;
    int unsigned parity_pct;
    int unsigned extra_pct;
    int unsigned analyzer_pct;
    int unsigned return_gap;
    int unsigned cut_at;
    int unsigned isolate_at;
    error_kind_e error;
    bit          late_discard;
    int unsigned stale_pct;
    int unsigned stale_max;
    bit          stale_after_stop;
    bit          ecc_on;
    int unsigned sev_pct;
    int unsigned reserved_pct;
    int unsigned cpar_pct;
    bit          check_only;
    int unsigned run_min;
  } scenario_t;

  typedef struct {
    logic [TAG_W-1:0]     tag;
    word_addr_t           addr;
    logic [CW_W-1:0]      expected;
    logic                 compare;
    logic                 reread_ok;
    logic                 reread;
    logic [PAT_IDX_W-1:0] pattern;
    logic [PC_W-1:0]      pc;
    longint               issued;
  } read_t;

  typedef struct {
    word_addr_t           addr;
    logic [CW_W-1:0]      expected;
    logic [CW_W-1:0]      mask;
    logic [POP_W-1:0]     popcount;
    logic                 parity_err;
    logic [PAT_IDX_W-1:0] pattern;
    logic [PC_W-1:0]      pc;
    int unsigned          requests;
    int unsigned          returns;
    logic                 stable;
  } word_t;

  typedef struct {
    longint                when;
    logic [PORT_TAG_W-1:0] tag;
    logic [DATA_W-1:0]     data;
    logic [ECC_K-1:0]      check;
    sev_e                  sev;
    logic [PAR_W-1:0]      par;
    logic                  cpar;
  } return_t;

  logic clk;
  logic rst_n;
  cfg_t cfg;
  logic start;
  logic rd_issue_valid;
  rd_issue_t rd_issue;
  logic rd_room;
  logic [ANA_LEVEL_W-1:0] ana_level;
  logic rd_valid;
  logic [DATA_W-1:0] rd_data;
  logic [PAR_W-1:0] rd_par;
  logic [PORT_TAG_W-1:0] rd_tag;
  logic [ECC_K-1:0] rd_check;
  sev_e rd_sev;
  logic rd_cpar;
  logic syn_valid;
  syn_evt_t syn;
  logic [GEN_W-1:0] tag_gen;
  logic reread_valid;
  logic reread_ready;
  reread_req_t reread;
  logic release_valid;
  word_addr_t release_addr;
  logic drained;
  logic settled;
  logic isolate;
  logic fail_valid;
  fail_rec_t fail;
  chan_evt_t evt;
  logic stop;
  ch_err_e err;
  logic [DISCARD_W-1:0] discard;

  aq_cmp dut (
      .clk(clk),
      .rst_n(rst_n),
      .i_cfg(cfg),
      .i_start(start),
      .i_isolate(isolate),
      .i_rd_issue_valid(rd_issue_valid),
      .i_rd_issue(rd_issue),
      .o_rd_room(rd_room),
      .i_ana_level(ana_level),
      .i_rd_valid(rd_valid),
      .i_rd_data(rd_data),
      .i_rd_par(rd_par),
      .i_rd_tag(rd_tag),
      .i_rd_check(rd_check),
      .i_rd_sev(rd_sev),
      .i_rd_cpar(rd_cpar),
      .o_reread_valid(reread_valid),
      .i_reread_ready(reread_ready),
      .o_reread(reread),
      .o_release_valid(release_valid),
      .o_release_addr(release_addr),
      .o_drained(drained),
      .o_settled(settled),
      .o_fail_valid(fail_valid),
      .o_fail(fail),
      .o_evt(evt),
      .o_syn_valid(syn_valid),
      .o_syn(syn),
      .o_stop(stop),
      .o_err(err),
      .o_discard(discard)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Count the starts for the tag generation, as the channel engine and the comparator do
  always @(posedge clk) begin
    if (!rst_n) tag_gen <= '0;
    else if (start) tag_gen <= tag_gen + 1'b1;
  end

  longint cycle;
  int unsigned passed;
  int unsigned scenarios;
  int unsigned skipped;
  int only;
  int unsigned failed;
  int unsigned errors_in_scenario;
  scenario_t sc;
  bit running;

  // Array contents and faults
  logic [CW_W-1:0] stable_mask[WORDS];
  logic [CW_W-1:0] flaky_mask[WORDS];

  // Scheduler stand-in
  bit present_valid;
  bit present_reread;
  bit partner_owed;
  rd_issue_t present;
  logic [TAG_W-1:0] next_tag;
  int unsigned originals_left;
  int unsigned issued_total;
  int unsigned drop_at;
  bit array_silent;
  bit late_sent;
  int unsigned stale_sent;
  int unsigned stale_on_head;
  int unsigned stale_on_reread;
  int unsigned stale_after_error;

  // Array stand-in
  return_t returns[$];
  longint last_return;

  // Analyzer stand-in
  int unsigned level;
  bit fail_seen;

  // Reference model state
  read_t mq[$];
  word_t words[$];
  bit stopped;
  longint error_port;
  ch_err_e error_code;
  bit exp_rec_valid[longint];
  fail_rec_t exp_rec[longint];
  chan_evt_t exp_evt[longint];
  bit exp_rel_valid[longint];
  word_addr_t exp_rel_addr[longint];
  int exp_end[longint];
  int exp_class_delta[longint];
  bit pend_valid;
  word_addr_t pend_addr;
  longint pushed_orig;
  longint ended;
  longint queue_count;
  int class_count;
  bit accepted_prev;
  bit accepted_prev2;
  bit return_prev;
  int unsigned level_prev;
  bit fail_prev;
  int unsigned records_seen;
  int unsigned room_low_cycles;
  int unsigned bypass_cycles;
  int unsigned queue_full_cycles;
  int unsigned releases_seen;
  int unsigned originals_pushed;
  int unsigned classes_seen[4];
  int unsigned events_seen[6];
  longint last_activity;
  bit isolated;
  int unsigned flushed;
  int unsigned settled_checks;
  int exp_discard[longint];
  int unsigned originals_handshaked;
  int unsigned discard_seen;
  int unsigned late_originals;

  // Syndrome events
  bit exp_syn_valid[longint];
  syn_evt_t exp_syn[longint];
  bit exp_syn_late[longint];
  bit exp_syn_record[longint];
  int unsigned syn_by_sev[4];
  int unsigned syn_parity;
  int unsigned syn_late;
  int unsigned syn_with_record;
  int unsigned syn_run;
  int unsigned syn_run_max;
  int unsigned quiet_rereads;
  int unsigned quiet_dummies;
  int unsigned quiet_unaccepted;
  int unsigned quiet_check_differs;
  int unsigned check_parity_only;
  int unsigned check_only_records;

  function automatic int unsigned word_index(word_addr_t a);
    return {a.bank[1:0], a.row[2:0], a.col[1:0]};
  endfunction

  function automatic logic [POP_W-1:0] ones(logic [CW_W-1:0] v);
    logic [POP_W-1:0] n = '0;
    for (int i = 0; i < CW_W; i++) n += POP_W'(v[i]);
    return n;
  endfunction

  function automatic logic [CW_W-1:0] random_codeword();
    return CW_W'({$urandom, $urandom, $urandom});
  endfunction

  // Even parity over the check field and the severity
  function automatic logic check_par_of(logic [ECC_K-1:0] check, sev_e sev);
    logic p = 1'b0;
    for (int i = 0; i < ECC_K; i++) p ^= check[i];
    return p ^ sev[1] ^ sev[0];
  endfunction

  // Severity of a return, NONE unless drawn
  function automatic sev_e random_sev();
    if (pct() >= sc.sev_pct) return SEV_NONE;
    if (pct() < sc.reserved_pct) return SEV_RESERVED;
    return (pct() < 50) ? SEV_CORRECTED : SEV_UNCORRECTABLE;
  endfunction

  // Codeword bits that the comparator compares in the mode of the scenario
  function automatic logic [CW_W-1:0] compared_bits();
    return sc.ecc_on ? CW_W'({DATA_W{1'b1}}) : '1;
  endfunction

  // Fault mask of one word, only in the check bits when the scenario says so
  function automatic logic [CW_W-1:0] random_fault();
    logic [CW_W-1:0] m;
    m = random_codeword() & random_codeword();
    if (sc.check_only) m[DATA_W-1:0] = '0;
    return m;
  endfunction

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      failed++;
      errors_in_scenario++;
      if (errors_in_scenario <= 10) $display("  FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  // Build a new original read
  function automatic rd_issue_t new_read(bit pair_first);
    rd_issue_t r;
    r.tag = '0;
    r.bank = BANK_W'($urandom_range(3, 0));
    r.row = ROW_W'($urandom_range(7, 0));
    r.col = COL_W'($urandom_range(3, 0));
    r.expected = random_codeword();
    r.compare = (pct() >= sc.dummy_pct);
    r.reread_ok = !pair_first && (pct() >= sc.unclassed_pct);
    r.reread = 1'b0;
    r.pattern = PAT_IDX_W'($urandom);
    r.pc = PC_W'($urandom);
    return r;
  endfunction

  // Expect a fail record at a cycle
  function automatic void expect_record(
      input longint at, input word_addr_t addr, input logic [CW_W-1:0] mask,
      input logic [POP_W-1:0] popcount, input logic [PAT_IDX_W-1:0] pattern,
      input logic [PC_W-1:0] pc, input fail_class_e fclass, input logic parity_err);
    exp_rec_valid[at] = 1'b1;
    exp_rec[at] = '{
        bank: addr.bank,
        row: addr.row,
        col: addr.col,
        mask: mask,
        popcount: popcount,
        pattern: pattern,
        pc: pc,
        fclass: fclass,
        parity_err: parity_err
    };
  endfunction

  // Add to a per-cycle count that may not be set yet
  function automatic void add_at(ref int counts[longint], input longint at, input int amount);
    counts[at] = (counts.exists(at) ? counts[at] : 0) + amount;
  endfunction

  // Count a scenario and tell whether to skip it, as +only= picks one
  function automatic bit skip_scenario();
    scenarios++;
    if (only >= 0 && scenarios != only) begin
      skipped++;
      return 1'b1;
    end
    errors_in_scenario = 0;
    return 1'b0;
  endfunction

  // Tally the scenario
  function automatic void end_scenario();
    if (errors_in_scenario == 0) begin
      passed++;
      $display("  pass");
    end else begin
      $display("  FAILED with %0d mismatches", errors_in_scenario);
    end
  endfunction

  // Drive the stand-ins in the middle of each cycle
  always @(negedge clk) begin
    rd_issue_valid <= 1'b0;
    reread_ready <= 1'b0;
    rd_valid <= 1'b0;
    if (running) begin
      // Analyzer level counts a record from the cycle after it
      if (fail_seen) level++;
      fail_seen = fail_valid;
      check(level <= ANA_FIFO_DEPTH, $sformatf("analyzer level %0d overflows", level));
      if (level > 0 && pct() < sc.analyzer_pct) level--;
      ana_level <= ANA_LEVEL_W'(level);

      // An isolated channel hands over nothing more
      if (isolate) present_valid = 1'b0;

      // Present a new read
      if (!present_valid && !stop && !isolate) begin
        if (partner_owed) begin
          present = new_read(1'b0);
          present_valid = 1'b1;
          present_reread = 1'b0;
          partner_owed = 1'b0;
        end else if (rd_room && reread_valid) begin
          present.tag = '0;
          present.bank = reread.bank;
          present.row = reread.row;
          present.col = reread.col;
          present.expected = reread.expected;
          present.compare = 1'b1;
          present.reread_ok = 1'b0;
          present.reread = 1'b1;
          present.pattern = reread.pattern;
          present.pc = reread.pc;
          present_valid = 1'b1;
          present_reread = 1'b1;
        end else if (rd_room && originals_left > 0 && pct() < sc.issue_pct) begin
          if (originals_left > 1 && pct() < sc.pair_pct) begin
            present = new_read(1'b1);
            partner_owed = 1'b1;
            originals_left -= 2;
          end else begin
            present = new_read(1'b0);
            originals_left--;
          end
          present_valid  = 1'b1;
          present_reread = 1'b0;
        end
      end

      // A scheduler that decided a cycle ahead still hands over one read after the stop
      if (!present_valid && stop && sc.late_discard && !late_sent) begin
        present = new_read(1'b0);
        present_valid = 1'b1;
        present_reread = 1'b0;
        late_sent = 1'b1;
      end

      // Hand over the presented read
      if (sc.isolate_at != 0 && cycle >= sc.isolate_at) isolate <= 1'b1;
      if (present_valid && (partner_owed || pct() >= sc.stall_pct)) begin
        rd_issue_t r;
        return_t ret;
        int unsigned w;
        int unsigned extra;
        logic [CW_W-1:0] word;
        int unsigned flip;
        r = present;
        r.tag = next_tag;
        next_tag++;
        rd_issue_valid <= 1'b1;
        rd_issue <= r;
        if (present_reread) reread_ready <= 1'b1;
        present_valid = 1'b0;
        issued_total++;

        // Work out the return
        w = word_index('{bank: r.bank, row: r.row, col: r.col});
        extra = (pct() < sc.late_pct) ? $urandom_range(sc.late_max, 1) : 0;
        ret.when = cycle + sc.latency + extra;
        if (ret.when < last_return + sc.return_gap) ret.when = last_return + sc.return_gap;
        ret.tag = {tag_gen, r.tag};
        word = r.expected ^ stable_mask[w] ^ (flaky_mask[w] & random_codeword());
        if (pct() < sc.flip_pct) begin
          flip = sc.check_only ? $urandom_range(CW_W - 1, DATA_W) : $urandom_range(CW_W - 1, 0);
          word[flip] ^= 1'b1;
        end
        ret.data = word[DATA_W-1:0];
        ret.sev  = random_sev();

        // With ECC on the check field carries the syndrome, 0 only for NONE
        if (!sc.ecc_on) ret.check = word[CW_W-1:DATA_W];
        else if (ret.sev == SEV_NONE) ret.check = '0;
        else ret.check = ECC_K'($urandom_range(2 ** ECC_K - 1, 1));
        ret.par  = parity_of(ret.data);
        ret.cpar = check_par_of(ret.check, ret.sev);
        if (pct() < sc.parity_pct) ret.par[$urandom_range(PAR_W-1, 0)] ^= 1'b1;
        if (pct() < sc.cpar_pct) ret.cpar ^= 1'b1;
        if (sc.error == FAULT_MISTAG && issued_total == drop_at) ret.tag ^= TAG_W'(5);
        if ((sc.error == FAULT_DROP || sc.error == FAULT_TIMEOUT) && issued_total == drop_at) begin
          if (sc.error == FAULT_TIMEOUT) array_silent = 1'b1;
        end else if (!array_silent) begin
          returns.push_back(ret);
          last_return = ret.when;
        end
      end

      // Return data
      if (returns.size() > 0 && returns[0].when == cycle) begin
        return_t ret;
        ret = returns.pop_front();
        rd_valid <= 1'b1;
        rd_data  <= ret.data;
        rd_check <= ret.check;
        rd_sev   <= ret.sev;
        rd_par   <= ret.par;
        rd_cpar  <= ret.cpar;
        rd_tag   <= ret.tag;
      end else if (sc.stale_pct != 0 && stale_sent < sc.stale_max && (stop || !sc.stale_after_stop)
                   && pct() < sc.stale_pct) begin
        // Send a return of an earlier test, with the head's tag bits when a read is queued
        logic [TAG_W-1:0] low;
        low = (mq.size() > 0) ? mq[0].tag : TAG_W'($urandom);
        rd_valid <= 1'b1;
        rd_data  <= random_word();
        rd_check <= ECC_K'($urandom);
        rd_sev   <= sev_e'($urandom_range(3, 1));
        rd_par   <= '0;
        rd_cpar  <= 1'($urandom);
        rd_tag   <= {tag_gen - GEN_W'($urandom_range(15, 1)), low};
        stale_sent++;
        if (mq.size() > 0) stale_on_head++;
        if (mq.size() > 0 && mq[0].reread) stale_on_reread++;
        if (stop) stale_after_error++;
      end else if (returns.size() == 0 && !present_valid && mq.size() == 0 && originals_left > 0
                   && !isolate && pct() < sc.extra_pct) begin
        rd_valid <= 1'b1;
        rd_data  <= random_word();
        rd_check <= ECC_K'($urandom);
        rd_sev   <= sev_e'($urandom_range(3, 1));
        rd_par   <= '0;
        rd_cpar  <= 1'($urandom);
        rd_tag   <= {tag_gen, TAG_W'($urandom)};
      end
    end
  end

  // Reference model, one step per cycle
  always @(posedge clk) begin
    if (running) begin
      chan_evt_t e;
      bit exp_room;
      bit exp_drained;
      bit accepted_now;
      bit stale;
      bit rec_now;
      int unsigned active_words;

      // Settled: nothing outstanding or in classing, and after an error a quiet
      // return lane for rd_timeout + 1 cycles
      if (stopped && cycle >= error_port + 3) begin
        check(settled == (cycle - last_activity > longint'(sc.timeout) + 1), $sformatf(
              "settled %0b, %0d cycles after the last handshake or return",
              settled,
              cycle - last_activity
              ));
        settled_checks++;
      end else if (!stopped && (mq.size() > 0 || words.size() > 0 || return_prev)) begin
        check(!settled, "settled with reads outstanding or words in classing");
        settled_checks++;
      end
      if (rd_issue_valid || rd_valid) last_activity = cycle;

      // Room and drain for this cycle, from the state after the previous one
      exp_room = !(stopped && cycle >= error_port + 2)
          && (queue_count + 2 <= 128)
          && ((pushed_orig - ended + level_prev + fail_prev + 2 <= 128) || reread_valid);
      class_count += exp_class_delta.exists(cycle) ? exp_class_delta[cycle] : 0;
      exp_drained = (stopped && cycle >= error_port + 2)
          || ((queue_count == 0) && !return_prev && !accepted_prev2 && (class_count == 0)
              && !(pend_valid && exp_rel_valid.exists(cycle)));
      if (!exp_room && !stop) room_low_cycles++;
      if (exp_room && !(pushed_orig - ended + level_prev + fail_prev + 2 <= 128)) bypass_cycles++;
      if (queue_count + 2 > 128) queue_full_cycles++;
      check(rd_room == exp_room, $sformatf(
            "room %0b, expected %0b (queue %0d, reserved %0d, level %0d)",
            rd_room,
            exp_room,
            queue_count,
            pushed_orig - ended,
            level_prev
            ));
      if (!isolated) begin
        check(drained == exp_drained, $sformatf("drained %0b, expected %0b", drained, exp_drained));
      end
      queue_count -= accepted_prev;

      // Reports of this cycle
      // After isolation, the words left in classing are logged unclassed once all is compared
      if (isolated && fail_valid && !exp_rec_valid.exists(cycle)) begin
        check(mq.size() == 0 && words.size() > 0, "record with no word left to log");
        if (words.size() > 0) begin
          expect_record(cycle, words[0].addr, words[0].mask, words[0].popcount, words[0].pattern,
                        words[0].pc, CLS_UNCLASSED, words[0].parity_err);
          check(words[0].requests < sc.reread, "logged a word whose re-reads were all issued");
          void'(words.pop_front());
          flushed++;
        end
      end
      check(fail_valid == (exp_rec_valid.exists(cycle)), $sformatf(
            "record valid %0b, expected %0b", fail_valid, exp_rec_valid.exists(cycle)));
      if (fail_valid && exp_rec_valid.exists(cycle)) begin
        check(fail == exp_rec[cycle], $sformatf("record %p, expected %p", fail, exp_rec[cycle]));
        classes_seen[fail.fclass]++;
        records_seen++;
        if (fail.mask[DATA_W-1:0] == '0 && fail.mask != '0) check_only_records++;
      end

      // Syndrome event of this cycle
      check(syn_valid == exp_syn_valid.exists(cycle), $sformatf(
            "syndrome valid %0b, expected %0b", syn_valid, exp_syn_valid.exists(cycle)));
      if (syn_valid && exp_syn_valid.exists(cycle)) begin
        check(syn == exp_syn[cycle], $sformatf("syndrome %p, expected %p", syn, exp_syn[cycle]));
        syn_by_sev[syn.severity]++;
        if (syn.parity_err) syn_parity++;
        if (exp_syn_late[cycle]) syn_late++;
        if (exp_syn_record[cycle] && fail_valid) syn_with_record++;
      end
      syn_run = syn_valid ? syn_run + 1 : 0;
      if (syn_run > syn_run_max) syn_run_max = syn_run;
      e = exp_evt.exists(cycle) ? exp_evt[cycle] : '0;
      check(evt == e, $sformatf("events %b, expected %b", evt, e));
      if (evt.parity_err) events_seen[0]++;
      if (evt.late) events_seen[1]++;
      if (evt.spurious) events_seen[2]++;
      if (evt.reread) events_seen[4]++;
      if (evt.intermittent) events_seen[5]++;
      if (exp_rel_valid.exists(cycle)) begin
        check(release_valid && release_addr == exp_rel_addr[cycle], $sformatf(
              "report release %0b %p, expected %p", release_valid, release_addr, exp_rel_addr[cycle]
              ));
      end else if (pend_valid) begin
        check(release_valid && release_addr == pend_addr, $sformatf(
              "classing release %0b %p, expected %p", release_valid, release_addr, pend_addr));
        pend_valid = 1'b0;
      end else begin
        check(!release_valid, "unexpected release");
      end
      if (release_valid) releases_seen++;
      ended += exp_end.exists(cycle) ? exp_end[cycle] : 0;
      check(stop == (stopped && cycle >= error_port + 2), $sformatf("stop %0b", stop));

      // Reads left without a result by the error: the queue and classing at once, later
      // originals one by one
      if (stopped && cycle == error_port + 2) begin
        int left;
        left = words.size();
        foreach (mq[i]) if (!mq[i].reread) left++;
        add_at(exp_discard, cycle + 1, left);
      end
      if (rd_issue_valid && !rd_issue.reread) begin
        originals_handshaked++;
        if (stopped && cycle >= error_port + 2) begin
          add_at(exp_discard, cycle + 1, 1);
          late_originals++;
        end
      end
      check(int'(discard) == (exp_discard.exists(cycle) ? exp_discard[cycle] : 0), $sformatf(
            "discard %0d, expected %0d", discard, exp_discard.exists(cycle) ? exp_discard[cycle] : 0
            ));
      discard_seen += discard;
      if (stop)
        check(err == error_code, $sformatf("error %s, expected %s", err.name(), error_code.name()));

      // Re-read request handshakes
      active_words = 0;
      foreach (words[i]) if (words[i].requests < sc.reread) active_words++;
      if (reread_valid && !stop) check(active_words > 0, "re-read presented without a word");
      if (isolated) check(!reread_valid, "re-read request after the isolation");

      // A re-read can still be accepted in the first cycle of the isolation
      if (isolate) isolated = 1'b1;
      if (reread_valid && reread_ready) begin
        int k;
        k = -1;
        foreach (words[i]) begin
          if (k < 0 && words[i].requests < sc.reread) k = i;
        end
        check(k >= 0, "re-read request without a word in classing");
        if (k >= 0) begin
          check(
              reread.expected == words[k].expected && reread.bank == words[k].addr.bank
                && reread.row == words[k].addr.row && reread.col == words[k].addr.col
                && reread.pattern == words[k].pattern && reread.pc == words[k].pc,
              "re-read request fields");
          words[k].requests++;
          if (words[k].requests == sc.reread) begin
            check(!pend_valid, "second classing release waiting");
            pend_valid = 1'b1;
            pend_addr  = words[k].addr;
          end
        end
      end

      // Issue
      if (rd_issue_valid && !(stopped && cycle >= error_port + 2)) begin
        read_t r;
        r.tag = rd_issue.tag;
        r.addr = '{bank: rd_issue.bank, row: rd_issue.row, col: rd_issue.col};
        r.expected = rd_issue.expected;
        r.compare = rd_issue.compare;
        r.reread_ok = rd_issue.reread_ok;
        r.reread = rd_issue.reread;
        r.pattern = rd_issue.pattern;
        r.pc = rd_issue.pc;
        r.issued = cycle;
        mq.push_back(r);
        queue_count++;
        if (!r.reread) begin
          pushed_orig++;
          originals_pushed++;
        end
      end

      // Return at this port cycle
      accepted_now = 1'b0;
      stale = rd_valid && (rd_tag[PORT_TAG_W-1:TAG_W] != tag_gen);
      e = exp_evt.exists(cycle + 3) ? exp_evt[cycle+3] : '0;
      if (rd_valid && rd_sev != SEV_NONE) quiet_unaccepted++;
      if (stopped && error_port < cycle) begin
        if (rd_valid) e.spurious = 1'b1;
      end else begin
        bit outstanding;
        longint age;
        outstanding = (mq.size() > 0) && (mq[0].issued < cycle);
        age = outstanding ? cycle - mq[0].issued : 0;
        if (outstanding && age > sc.timeout) begin
          stopped = 1'b1;
          error_port = cycle;
          error_code = CERR_READ_TIMEOUT;
          if (rd_valid) e.spurious = 1'b1;
        end else if (stale) begin
          e.spurious = 1'b1;
        end else if (rd_valid && !outstanding) begin
          e.spurious = 1'b1;
        end else if (rd_valid && rd_tag[TAG_W-1:0] != mq[0].tag) begin
          stopped = 1'b1;
          error_port = cycle;
          error_code = CERR_TAG;
        end else if (rd_valid) begin
          read_t r;
          logic [CW_W-1:0] mask;
          logic par_err;
          r = mq.pop_front();
          accepted_now = 1'b1;
          if (rd_sev != SEV_NONE) quiet_unaccepted--;
          mask = ({rd_check, rd_data} ^ r.expected) & compared_bits();
          par_err = (parity_of(rd_data) != rd_par) || (check_par_of(rd_check, rd_sev) != rd_cpar);
          if (par_err && parity_of(rd_data) == rd_par) check_parity_only++;
          e.parity_err = par_err;
          e.late = (age > sc.latency);
          if (sc.ecc_on && rd_check != r.expected[CW_W-1:DATA_W]) quiet_check_differs++;

          // Every compared original read with ECC on and a severity gives one syndrome event
          if (sc.ecc_on && !r.reread && r.compare && rd_sev != SEV_NONE) begin
            exp_syn_valid[cycle+3] = 1'b1;
            exp_syn[cycle+3] = '{
                bank: r.addr.bank,
                row: r.addr.row,
                col: r.addr.col,
                severity: rd_sev,
                syndrome: rd_check,
                parity_err: par_err,
                pattern: r.pattern,
                pc: r.pc
            };
            exp_syn_late[cycle+3] = e.late;
            exp_syn_record[cycle+3] = (mask != '0) && (sc.reread == 0 || !r.reread_ok);
          end else if (rd_sev != SEV_NONE && r.reread) begin
            quiet_rereads++;
          end else if (rd_sev != SEV_NONE && !r.compare) begin
            quiet_dummies++;
          end
          if (r.reread) begin
            e.reread = 1'b1;
            check(words.size() > 0, "model: re-read without a word");
            if (words.size() > 0) begin
              words[0].returns++;
              if (mask != words[0].mask) words[0].stable = 1'b0;
              if (words[0].returns == sc.reread) begin
                word_t w;
                w = words.pop_front();
                e.intermittent = !w.stable;
                expect_record(cycle + 3, w.addr, w.mask, w.popcount, w.pattern, w.pc,
                              w.stable ? CLS_STABLE : CLS_INTERMITTENT, w.parity_err);
                exp_end[cycle+3] = 1;
                add_at(exp_class_delta, cycle + 3, -1);
              end
            end
          end else if (!r.compare || mask == '0) begin
            exp_rel_valid[cycle+3] = 1'b1;
            exp_rel_addr[cycle+3] = r.addr;
            exp_end[cycle+3] = 1;
          end else if (sc.reread == 0 || !r.reread_ok) begin
            expect_record(cycle + 3, r.addr, mask, ones(mask), r.pattern, r.pc,
                          (sc.reread == 0) ? CLS_NONE : CLS_UNCLASSED, par_err);
            exp_rel_valid[cycle+3] = 1'b1;
            exp_rel_addr[cycle+3] = r.addr;
            exp_end[cycle+3] = 1;
          end else begin
            word_t w;
            w.addr = r.addr;
            w.expected = r.expected;
            w.mask = mask;
            w.popcount = ones(mask);
            w.parity_err = par_err;
            w.pattern = r.pattern;
            w.pc = r.pc;
            w.requests = 0;
            w.returns = 0;
            w.stable = 1'b1;
            words.push_back(w);
            add_at(exp_class_delta, cycle + 3, 1);
          end
        end
      end
      if (e != '0) exp_evt[cycle+3] = e;

      // Remember for the next cycle
      return_prev = rd_valid;
      accepted_prev2 = accepted_prev;
      accepted_prev = accepted_now;
      level_prev = ana_level;
      fail_prev = fail_valid;
      cycle++;
    end
  end

  // Run one scenario from a start pulse until the channel is quiet
  task automatic run(input scenario_t s);
    int unsigned quiet;
    longint begin_cycle;
    sc = s;
    if (skip_scenario()) return;
    $display("scenario %s: %s, R = %0d, latency %0d, timeout %0d, %0d reads", s.name,
             s.ecc_on ? "ECC on" : "bypass", s.reread, s.latency, s.timeout, s.reads);

    // Faults of this scenario
    for (int w = 0; w < WORDS; w++) begin
      stable_mask[w] = '0;
      flaky_mask[w]  = '0;
      if (pct() < s.stable_pct) stable_mask[w] = random_fault();
      else if (pct() < s.intermittent_pct) flaky_mask[w] = random_fault();
    end

    // Configure and start
    @(negedge clk);
    cfg.rd_latency = LAT_W'(s.latency);
    cfg.rd_timeout = TIMEOUT_W'(s.timeout);
    cfg.reread = REREAD_W'(s.reread);
    cfg.ecc_on = s.ecc_on;
    start <= 1'b1;
    @(negedge clk);
    start <= 1'b0;
    mq.delete();
    words.delete();
    returns.delete();
    exp_rec_valid.delete();
    exp_rec.delete();
    exp_evt.delete();
    exp_rel_valid.delete();
    exp_rel_addr.delete();
    exp_end.delete();
    exp_class_delta.delete();
    exp_discard.delete();
    exp_syn_valid.delete();
    exp_syn.delete();
    exp_syn_late.delete();
    exp_syn_record.delete();
    syn_by_sev = '{default: 0};
    syn_parity = 0;
    syn_late = 0;
    syn_with_record = 0;
    syn_run = 0;
    syn_run_max = 0;
    quiet_rereads = 0;
    quiet_dummies = 0;
    quiet_unaccepted = 0;
    quiet_check_differs = 0;
    check_parity_only = 0;
    check_only_records = 0;
    originals_handshaked = 0;
    discard_seen = 0;
    late_originals = 0;
    stopped = 1'b0;
    error_port = 0;
    error_code = CERR_NONE;
    pend_valid = 1'b0;
    pushed_orig = 0;
    ended = 0;
    queue_count = 0;
    class_count = 0;
    accepted_prev = 1'b0;
    accepted_prev2 = 1'b0;
    return_prev = 1'b0;
    level = 0;
    level_prev = 0;
    fail_seen = 1'b0;
    fail_prev = 1'b0;
    present_valid = 1'b0;
    partner_owed = 1'b0;
    next_tag = '0;
    originals_left = s.reads;
    issued_total = 0;
    drop_at = s.reads / 2;
    array_silent = 1'b0;
    late_sent = 1'b0;
    stale_sent = 0;
    stale_on_head = 0;
    stale_on_reread = 0;
    stale_after_error = 0;
    last_return = 0;
    records_seen = 0;
    room_low_cycles = 0;
    bypass_cycles = 0;
    queue_full_cycles = 0;
    releases_seen = 0;
    originals_pushed = 0;
    classes_seen = '{default: 0};
    events_seen = '{default: 0};
    last_activity = 0;
    isolated = 1'b0;
    flushed = 0;
    settled_checks = 0;
    isolate <= 1'b0;
    cycle = 0;
    running = 1'b1;
    begin_cycle = cycle;

    // Run until everything is issued and the comparator is quiet
    quiet = 0;
    while (quiet < 80 && cycle < CYCLE_LIMIT && !(s.cut_at != 0 && cycle >= s.cut_at)) begin
      @(posedge clk);
      if (((originals_left == 0 && !present_valid && !partner_owed) || stop || isolate)
          && returns.size() == 0 && (drained || stop || isolate) && settled)
        quiet++;
      else quiet = 0;
      if (cycle % 5000 == 0) begin
        $display("  cycle %0d, %0d reads issued", cycle, issued_total);
        if (only >= 0)
          $display(
              "  left %0d present %0d reread %0d room %0d rv %0d returns %0d drained %0d mq %0d words %0d stop %0d",
              originals_left,
              present_valid,
              present_reread,
              rd_room,
              reread_valid,
              returns.size(),
              drained,
              mq.size(),
              words.size(),
              stop
          );
      end
    end
    running = 1'b0;
    @(negedge clk);
    rd_issue_valid <= 1'b0;
    rd_valid <= 1'b0;
    reread_ready <= 1'b0;
    isolate <= 1'b0;

    // Reset in mid-traffic, every output must be idle from the second cycle
    if (s.cut_at != 0) begin
      rst_n <= 1'b0;
      @(posedge clk);
      for (int i = 0; i < 4; i++) begin
        @(posedge clk);
        check(
            !rd_room && !reread_valid && !fail_valid && !release_valid && evt == '0 && !stop
                && discard == '0 && !syn_valid,
            "outputs not idle in reset");
        @(negedge clk);
      end
      rst_n <= 1'b1;
      $display("  reset after %0d cycles with %0d reads issued", cycle - begin_cycle, issued_total);
    end

    // Final state
    check(cycle < CYCLE_LIMIT, "scenario did not finish");
    if (s.cut_at != 0) begin
      check(issued_total > 100, "traffic too light before the reset");
    end else if (s.isolate_at != 0) begin
      check(!stopped && !stop, "unexpected stop");
      check(mq.size() == 0 && words.size() == 0, "words left after the isolation");
      check(flushed > 0, "no word was left in classing by the isolation");
      check(settled, "not settled after the isolation");
      check(discard_seen == 0, "reads discarded without an error");
      check(originals_handshaked == ended + flushed, $sformatf(
            "%0d originals, %0d ended and %0d logged after the isolation",
            originals_handshaked,
            ended,
            flushed
            ));
    end else if (s.error == FAULT_NONE) begin
      check(!stopped && !stop, "unexpected stop");
      check(mq.size() == 0 && words.size() == 0, "model not empty at the end");
      check(releases_seen == originals_pushed, $sformatf(
            "%0d releases for %0d original reads", releases_seen, originals_pushed));
      check(discard_seen == 0, "reads discarded without an error");
    end else begin
      check(stopped && stop, "error not raised");
      check(err == ((s.error == FAULT_TIMEOUT) ? CERR_READ_TIMEOUT : CERR_TAG), $sformatf(
            "error code %s", err.name()));
      check(discard_seen > 0, "no read discarded by the error");
      if (s.late_discard) check(late_originals > 0, "no original handshaked after the error");
      check(
          discard_seen + ended == originals_handshaked, $sformatf(
          "%0d discarded and %0d ended of %0d originals", discard_seen, ended, originals_handshaked
          ));
    end
    $display(
        "  %0d cycles, %0d reads, %0d records (none %0d, stable %0d, intermittent %0d, unclassed %0d)",
        cycle - begin_cycle, issued_total, records_seen, classes_seen[CLS_NONE],
        classes_seen[CLS_STABLE], classes_seen[CLS_INTERMITTENT], classes_seen[CLS_UNCLASSED]);
    $display("  events: parity %0d, late %0d, spurious %0d, re-read %0d, intermittent %0d",
             events_seen[0], events_seen[1], events_seen[2], events_seen[4], events_seen[5]);
    $display("  credit: room low %0d cycles, queue full %0d cycles, re-read bypass %0d cycles",
             room_low_cycles, queue_full_cycles, bypass_cycles);
    $display("  settling: %0d cycles checked, %0d words logged after the isolation",
             settled_checks, flushed);
    $display("  discarded: %0d reads, %0d of them handshaked after the error", discard_seen,
             late_originals);
    $display(
        "  syndromes: corrected %0d, uncorrectable %0d, reserved %0d, parity %0d, late %0d, with their record %0d, longest run %0d",
        syn_by_sev[SEV_CORRECTED], syn_by_sev[SEV_UNCORRECTABLE], syn_by_sev[SEV_RESERVED],
        syn_parity, syn_late, syn_with_record, syn_run_max);
    $display(
        "  no syndrome: %0d re-reads, %0d dummy reads, %0d unaccepted returns with a severity, %0d check fields unlike the expected check bits",
        quiet_rereads, quiet_dummies, quiet_unaccepted, quiet_check_differs);
    $display("  check bits: %0d check-parity-only errors, %0d records failing only in check bits",
             check_parity_only, check_only_records);

    // Make sure the scenario reached what it was written for
    if (!s.ecc_on) begin
      check(syn_by_sev.sum() == 0, "syndrome event in bypass");
    end else if (s.sev_pct != 0) begin
      check(syn_by_sev[SEV_CORRECTED] > 0 && syn_by_sev[SEV_UNCORRECTABLE] > 0,
            "no corrected or no uncorrectable event");
      if (s.reserved_pct != 0) check(syn_by_sev[SEV_RESERVED] > 0, "no event of severity 3");
      if (s.late_pct != 0) check(syn_late > 0, "no event of a late return");
      if (s.cpar_pct != 0) check(syn_parity > 0, "no event with a parity error");
      if (s.reread != 0) check(quiet_rereads > 0, "no re-read with a severity");
      if (s.dummy_pct != 0) check(quiet_dummies > 0, "no dummy read with a severity");
      if (s.error != FAULT_NONE || s.stale_pct != 0) begin
        check(quiet_unaccepted > 0, "no unaccepted return with a severity");
      end
      check(quiet_check_differs > 0, "no check field unlike the expected check bits");
    end
    if (s.cpar_pct != 0) check(check_parity_only > 0, "no check-parity error alone");
    if (s.check_only) begin
      if (!s.ecc_on) begin
        check(check_only_records > 0 && check_only_records == records_seen, $sformatf(
              "%0d of %0d records fail only in check bits", check_only_records, records_seen));
      end else check(records_seen == 0, "record in ECC mode with faults only in check bits");
    end
    if (s.run_min != 0) begin
      check(syn_run_max >= s.run_min, $sformatf(
            "longest run of syndrome events %0d, below %0d", syn_run_max, s.run_min));
    end
    if (s.stale_pct != 0) begin
      check(stale_sent >= s.stale_max / 2, $sformatf("only %0d stale returns sent", stale_sent));
      if (s.stale_after_stop)
        check(stale_after_error == stale_sent, "stale return before the error");
      else check(stale_on_head > 0 && stale_on_reread > 0, "no stale return on a queued read");
      $display(
          "  stale: %0d returns, %0d with the head's tag bits (%0d on a re-read), %0d after the error",
          stale_sent, stale_on_head, stale_on_reread, stale_after_error);
    end
    end_scenario();
  endtask

  // Send one stale return between tests and expect only a spurious event three cycles later
  task automatic stale_between_tests(input string after);
    int unsigned spurious_at;
    int unsigned pulses;
    bit stop_before;
    ch_err_e err_before;
    chan_evt_t others;
    if (skip_scenario()) return;
    $display("scenario stale return between tests, after %s", after);
    repeat (10) @(negedge clk);
    stop_before = stop;
    err_before  = err;
    #1;
    rd_valid = 1'b1;
    rd_data = random_word();
    rd_check = ECC_K'($urandom);
    rd_sev = SEV_UNCORRECTABLE;
    rd_par = '0;
    rd_cpar = check_par_of(rd_check, rd_sev);
    rd_tag = {tag_gen - 1'b1, TAG_W'($urandom)};
    pulses = 0;
    spurious_at = 0;
    for (int i = 0; i < 8; i++) begin
      @(posedge clk);
      if (evt.spurious) begin
        pulses++;
        spurious_at = i;
      end
      others = evt;
      others.spurious = 1'b0;
      check(others == '0, $sformatf("events %b after a stale return", evt));
      check(!fail_valid && !release_valid && !reread_valid && !syn_valid,
            "output after a stale return");
      check(stop == stop_before && err == err_before, "error changed by a stale return");
      check(discard == '0, "discard after a stale return");
    end
    check(pulses == 1 && spurious_at == 3, $sformatf(
          "%0d spurious pulses, the last %0d cycles after the return", pulses, spurious_at));
    end_scenario();
  endtask

  // Send a return in each cycle from first to last, counted from a start, while no read is
  // outstanding. Up to the start cycle a return carries the generation of the ending test, and
  // after it that of the new test, or one less for a stale return. Each must show as one spurious
  // event three cycles later and as nothing else.
  task automatic returns_at_start(input int first, input int last, input bit stale);
    logic [GEN_W-1:0] old_gen;
    logic [GEN_W-1:0] gen;
    int unsigned pulses;
    int unsigned new_test_pulses;
    int first_at;
    int last_at;
    int expected_new;
    chan_evt_t others;
    repeat (10) @(negedge clk);
    old_gen = tag_gen;
    pulses = 0;
    new_test_pulses = 0;
    first_at = -100;
    last_at = -100;
    for (int k = -7; k <= 8; k++) begin
      #1;
      gen = (k > 0) ? old_gen + 1'b1 : old_gen;
      start = (k == 0);
      rd_valid = (k >= first) && (k <= last);
      rd_data = random_word();
      rd_check = ECC_K'($urandom);
      rd_sev = SEV_CORRECTED;
      rd_par = '0;
      rd_cpar = 1'b0;
      rd_tag = {stale ? gen - 1'b1 : gen, TAG_W'($urandom)};
      @(posedge clk);
      if (evt.spurious) begin
        pulses++;
        if (first_at == -100) first_at = k;
        last_at = k;

        // The logger counts an event shown from the cycle before the start on in the new test
        if (k >= -1) new_test_pulses++;
      end
      others = evt;
      others.spurious = 1'b0;
      check(others == '0, $sformatf("events %b after returns at %0d to %0d", evt, first, last));
      check(!fail_valid && !release_valid && !stop && discard == '0 && !syn_valid, $sformatf(
            "output after returns at %0d to %0d", first, last));
      @(negedge clk);
    end
    start = 1'b0;
    rd_valid = 1'b0;

    // Check the pulses and the share of the new test
    expected_new = (last < -4) ? 0 : last - ((first > -4) ? first : -4) + 1;
    check(pulses == last - first + 1 && first_at == first + 3 && last_at == last + 3, $sformatf(
          "returns at %0d to %0d: %0d spurious pulses at %0d to %0d",
          first,
          last,
          pulses,
          first_at,
          last_at
          ));
    check(new_test_pulses == expected_new, $sformatf(
          "returns at %0d to %0d: %0d pulses for the new test, expected %0d",
          first,
          last,
          new_test_pulses,
          expected_new
          ));
  endtask

  // Send a stale return in one cycle from 6 cycles before a start to 1 cycle after it. The return
  // 2 cycles after a start runs with the last scenarios, which keeps the random draws of the
  // scenarios in between as they were.
  task automatic stale_around_start();
    if (skip_scenario()) return;
    $display("scenario stale returns from 6 cycles before a start to 1 cycle after it");
    for (int k = -6; k <= 1; k++) returns_at_start(k, k, 1'b1);
    end_scenario();
  endtask

  // Send a stale return 2 cycles after a start, then in every cycle from 6 cycles before a start
  // to 2 cycles after it
  task automatic stale_burst_at_start();
    if (skip_scenario()) return;
    $display("scenario stale returns 2 cycles after a start and from 6 before to 2 after it");
    returns_at_start(2, 2, 1'b1);
    returns_at_start(-6, 2, 1'b1);
    end_scenario();
  endtask

  // Send returns that are not stale around a start, one cycle at a time and then in every cycle
  task automatic current_returns_at_start();
    if (skip_scenario()) return;
    $display("scenario returns of the current test from 6 cycles before a start to 2 after it");
    for (int k = -6; k <= 2; k++) returns_at_start(k, k, 1'b0);
    returns_at_start(-6, 2, 1'b0);
    end_scenario();
  endtask

  function automatic scenario_t base(string name);
    scenario_t s;
    s.name = name;
    s.reread = 0;
    s.latency = 8;
    s.timeout = 60;
    s.reads = 3000;
    s.issue_pct = 80;
    s.stall_pct = 10;
    s.late_pct = 2;
    s.late_max = 10;
    s.dummy_pct = 10;
    s.unclassed_pct = 0;
    s.pair_pct = 5;
    s.stable_pct = 20;
    s.intermittent_pct = 20;
    s.flip_pct = 2;
    s.parity_pct = 3;
    s.extra_pct = 20;
    s.analyzer_pct = 90;
    s.return_gap = 1;
    s.cut_at = 0;
    s.isolate_at = 0;
    s.error = FAULT_NONE;
    s.late_discard = 1'b0;
    s.stale_pct = 0;
    s.stale_max = 0;
    s.stale_after_stop = 1'b0;
    s.ecc_on = 1'b0;
    s.sev_pct = 0;
    s.reserved_pct = 0;
    s.cpar_pct = 0;
    s.check_only = 1'b0;
    s.run_min = 0;
    return s;
  endfunction

  initial begin
    scenario_t s;
    void'($urandom(32'd2718));
    passed = 0;
    scenarios = 0;
    skipped = 0;
    if (!$value$plusargs("only=%d", only)) only = -1;
    failed = 0;
    running = 1'b0;
    cfg = '0;
    start = 1'b0;
    rd_issue_valid = 1'b0;
    rd_issue = '0;
    rd_valid = 1'b0;
    rd_data = '0;
    rd_par = '0;
    rd_tag = '0;
    rd_check = '0;
    rd_sev = SEV_NONE;
    rd_cpar = 1'b0;
    tag_gen = '0;
    reread_ready = 1'b0;
    isolate = 1'b0;
    ana_level = '0;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    s = base("no classing");
    run(s);
    stale_between_tests("a normal end");
    stale_around_start();

    s = base("stale returns on the head's tag bits R=3");
    s.reread = 3;
    s.stale_pct = 10;
    s.stale_max = 150;
    run(s);

    s = base("classing R=3");
    s.reread = 3;
    s.latency = 5;
    run(s);

    s = base("classing R=15, latency 63");
    s.reread = 15;
    s.latency = 63;
    s.timeout = 120;
    s.late_max = 20;
    run(s);

    s = base("unclassed pairs R=3");
    s.reread = 3;
    s.unclassed_pct = 40;
    s.pair_pct = 30;
    run(s);

    s = base("latency 1, R=1, back to back");
    s.reread = 1;
    s.latency = 1;
    s.timeout = 30;
    s.issue_pct = 100;
    s.stall_pct = 0;
    run(s);

    s = base("credit storm R=15, slow analyzer");
    s.reread = 15;
    s.latency = 20;
    s.stable_pct = 60;
    s.intermittent_pct = 60;
    s.issue_pct = 100;
    s.analyzer_pct = 20;
    run(s);

    s = base("fail storm R=0, full rate");
    s.stable_pct = 100;
    s.issue_pct = 100;
    s.stall_pct = 0;
    s.dummy_pct = 0;
    s.analyzer_pct = 60;
    run(s);

    s = base("slow array fills the queue");
    s.latency = 63;
    s.timeout = 1000;
    s.return_gap = 2;
    s.issue_pct = 100;
    run(s);

    s = base("classing against a full analyzer and queue");
    s.reread = 15;
    s.latency = 63;
    s.timeout = 2000;
    s.return_gap = 2;
    s.issue_pct = 100;
    s.stable_pct = 60;
    s.intermittent_pct = 60;
    s.analyzer_pct = 2;
    run(s);

    s = base("reset in mid-traffic R=3");
    s.reread = 3;
    s.issue_pct = 100;
    s.cut_at = 700;
    run(s);

    s = base("first cycle after reset, R=15");
    s.reread = 15;
    s.issue_pct = 100;
    s.stall_pct = 0;
    s.reads = 500;
    run(s);

    s = base("dropped return R=3");
    s.reread = 3;
    s.error = FAULT_DROP;
    run(s);

    s = base("tag mismatch R=0");
    s.error = FAULT_MISTAG;
    run(s);

    s = base("read timeout R=15");
    s.reread = 15;
    s.error = FAULT_TIMEOUT;
    run(s);

    s = base("stale returns after a read timeout R=3");
    s.reread = 3;
    s.error = FAULT_TIMEOUT;
    s.stale_pct = 10;
    s.stale_max = 30;
    s.stale_after_stop = 1'b1;
    run(s);
    stale_between_tests("a read timeout");

    s = base("read timeout, long timeout, late returns");
    s.reread = 2;
    s.timeout = 300;
    s.late_pct = 30;
    s.late_max = 200;
    s.error = FAULT_TIMEOUT;
    run(s);

    s = base("tag mismatch with pairs and words in classing R=7");
    s.reread = 7;
    s.latency = 40;
    s.pair_pct = 40;
    s.stall_pct = 0;
    s.issue_pct = 100;
    s.stable_pct = 50;
    s.error = FAULT_MISTAG;
    run(s);

    // A read presented before the stop and handed over after it is discarded on its own
    s = base("stalled reads handed over after a read timeout R=3");
    s.reread = 3;
    s.stall_pct = 70;
    s.issue_pct = 100;
    s.error = FAULT_TIMEOUT;
    s.late_discard = 1'b1;
    run(s);

    s = base("isolation with reads in flight and words in classing R=15");
    s.reread = 15;
    s.latency = 63;
    s.timeout = 200;
    s.stable_pct = 60;
    s.intermittent_pct = 40;
    s.issue_pct = 100;
    s.isolate_at = 900;
    run(s);

    s = base("check bits in bypass R=0");
    s.check_only = 1'b1;
    s.stable_pct = 30;
    s.sev_pct = 20;
    run(s);

    s = base("check bits in bypass with classing R=3");
    s.reread = 3;
    s.check_only = 1'b1;
    s.stable_pct = 30;
    s.intermittent_pct = 30;
    run(s);

    s = base("check-parity errors in bypass R=2");
    s.reread = 2;
    s.parity_pct = 0;
    s.cpar_pct = 10;
    run(s);

    s = base("ECC on ignores the check bits R=0");
    s.ecc_on = 1'b1;
    s.check_only = 1'b1;
    s.stable_pct = 30;
    s.intermittent_pct = 30;
    s.sev_pct = 50;
    s.reserved_pct = 20;
    run(s);

    s = base("syndromes with data fails and classing R=3");
    s.ecc_on = 1'b1;
    s.reread = 3;
    s.sev_pct = 40;
    s.reserved_pct = 20;
    s.cpar_pct = 3;
    s.late_pct = 5;
    run(s);

    s = base("syndromes of late returns with parity errors R=1");
    s.ecc_on = 1'b1;
    s.reread = 1;
    s.late_pct = 30;
    s.late_max = 20;
    s.parity_pct = 10;
    s.cpar_pct = 10;
    s.sev_pct = 60;
    s.reserved_pct = 10;
    run(s);

    s = base("syndrome every cycle R=0");
    s.ecc_on = 1'b1;
    s.sev_pct = 100;
    s.reserved_pct = 10;
    s.dummy_pct = 0;
    s.issue_pct = 100;
    s.stall_pct = 0;
    s.late_pct = 0;
    s.extra_pct = 0;
    s.flip_pct = 0;
    s.parity_pct = 0;
    s.stable_pct = 5;
    s.intermittent_pct = 0;
    s.run_min = 1000;
    run(s);

    s = base("syndromes with classing R=15, full rate");
    s.ecc_on = 1'b1;
    s.reread = 15;
    s.latency = 20;
    s.issue_pct = 100;
    s.stall_pct = 0;
    s.sev_pct = 70;
    s.reserved_pct = 10;
    s.stable_pct = 40;
    s.intermittent_pct = 40;
    s.analyzer_pct = 30;
    run(s);

    s = base("syndromes and stale returns R=3");
    s.ecc_on = 1'b1;
    s.reread = 3;
    s.sev_pct = 50;
    s.stale_pct = 10;
    s.stale_max = 150;
    run(s);

    s = base("syndromes and a dropped return R=3");
    s.ecc_on = 1'b1;
    s.reread = 3;
    s.sev_pct = 50;
    s.error = FAULT_DROP;
    run(s);

    s = base("syndromes and a tag mismatch R=7");
    s.ecc_on = 1'b1;
    s.reread = 7;
    s.latency = 40;
    s.stall_pct = 0;
    s.issue_pct = 100;
    s.sev_pct = 50;
    s.error = FAULT_MISTAG;
    run(s);

    s = base("syndromes and a read timeout R=3");
    s.ecc_on = 1'b1;
    s.reread = 3;
    s.sev_pct = 50;
    s.error = FAULT_TIMEOUT;
    s.stale_pct = 10;
    s.stale_max = 30;
    s.stale_after_stop = 1'b1;
    run(s);
    stale_between_tests("a read timeout with ECC on");

    s = base("syndromes and isolation R=15");
    s.ecc_on = 1'b1;
    s.reread = 15;
    s.latency = 63;
    s.timeout = 200;
    s.stable_pct = 60;
    s.intermittent_pct = 40;
    s.issue_pct = 100;
    s.isolate_at = 900;
    s.sev_pct = 50;
    run(s);

    s = base("syndromes and a reset in mid-traffic R=3");
    s.ecc_on = 1'b1;
    s.reread = 3;
    s.issue_pct = 100;
    s.cut_at = 700;
    s.sev_pct = 50;
    run(s);
    stale_burst_at_start();
    current_returns_at_start();

    if (skipped != 0) $display("%0d scenarios skipped", skipped);
    $display("%0d passed, %0d failed", passed, scenarios - skipped - passed);
    if (failed != 0) $fatal(1, "comparator bench failed with %0d mismatches", failed);
    $finish;
  end

endmodule
