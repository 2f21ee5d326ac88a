// Comparator harness random run

module aq_cmp_formal_tb;

  import aq_pkg::*;

  localparam int unsigned SEGMENTS = 20;
  localparam int unsigned SEGMENT_CYCLES = 600;
  localparam int unsigned QUIET_CYCLES = 150;

  typedef struct {
    int unsigned       due;
    logic [TAG_W-1:0]  tag;
    logic [DATA_W-1:0] data;
    logic [ECC_K-1:0]  check;
    sev_e              severity;
  } return_t;

  logic clk;
  logic rst_n;
  logic [LAT_W-1:0] rd_latency;
  logic [TIMEOUT_W-1:0] rd_timeout;
  logic [REREAD_W-1:0] reread;
  logic ecc_on;
  logic start;
  logic rd_issue_valid;
  rd_issue_t rd_issue;
  logic rd_valid;
  logic [DATA_W-1:0] rd_data;
  logic [PAR_W-1:0] rd_par;
  logic [PORT_TAG_W-1:0] rd_tag;
  logic [ECC_K-1:0] rd_check;
  sev_e rd_sev;
  logic rd_cpar;
  logic [GEN_W-1:0] tag_gen;
  int unsigned stale_returns;
  word_addr_t watch;
  return_t pending[$];
  return_t head;
  logic [TAG_W-1:0] next_tag;
  int unsigned now;
  int unsigned records;
  int unsigned releases;
  int unsigned watched_records;
  int unsigned syns;
  int unsigned watched_syns;
  logic [6:0] window;
  int unsigned around_start[7];
  int unsigned fewest_around;

  aq_cmp_formal u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .i_rd_latency    (rd_latency),
      .i_rd_timeout    (rd_timeout),
      .i_reread        (reread),
      .i_ecc_on        (ecc_on),
      .i_start         (start),
      .i_rd_issue_valid(rd_issue_valid),
      .i_rd_issue      (rd_issue),
      .i_ana_level     ('0),
      .i_rd_valid      (rd_valid),
      .i_rd_data       (rd_data),
      .i_rd_par        (rd_par),
      .i_rd_tag        (rd_tag),
      .i_rd_check      (rd_check),
      .i_rd_sev        (rd_sev),
      .i_rd_cpar       (rd_cpar),
      .i_watch         (watch)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Pick a word from a small set, so that words repeat
  function automatic word_addr_t small_word();
    word_addr_t word;
    word.bank = BANK_W'($urandom_range(1));
    word.row  = ROW_W'($urandom_range(1));
    word.col  = COL_W'($urandom_range(3));
    return word;
  endfunction

  // Read back a word, flipping bits of the odd columns now and then. With ECC on the check
  // field holds a syndrome and the data bits only are flipped.
  function automatic return_t array_read(input rd_issue_t issue);
    return_t ret;
    logic [CW_W-1:0] word;
    int unsigned draw;
    int unsigned top_bit;
    word = issue.expected;
    top_bit = ecc_on ? DATA_W - 1 : CW_W - 1;
    if (issue.col[0] && ($urandom_range(99) < 60)) begin
      word[$urandom_range(top_bit)] ^= 1'b1;
    end
    ret.data = word[DATA_W-1:0];
    ret.check = word[CW_W-1:DATA_W];
    ret.severity = SEV_NONE;
    if (ecc_on) begin
      draw = $urandom_range(99);
      ret.severity = (draw < 50) ? SEV_NONE : (draw < 80) ? SEV_CORRECTED
                   : (draw < 98) ? SEV_UNCORRECTABLE : SEV_RESERVED;
      ret.check = (ret.severity == SEV_NONE) ? '0 : ECC_K'($urandom_range((1 << ECC_K) - 1, 1));
    end
    return ret;
  endfunction

  // Drive a return of another generation
  task automatic drive_stale();
    return_t stale;
    stale.data = DATA_W'($urandom);
    stale.check = ECC_K'($urandom);
    stale.severity = ecc_on ? sev_e'($urandom_range(2)) : SEV_NONE;
    rd_valid = 1'b1;
    rd_tag = {tag_gen + GEN_W'($urandom_range(15, 1)), TAG_W'($urandom)};
    drive_return(stale);
    stale_returns++;
  endtask

  // Drive a return, with a wrong check parity now and then
  task automatic drive_return(input return_t ret);
    rd_data  = ret.data;
    rd_check = ret.check;
    rd_sev   = ret.severity;
    rd_par   = byte_parity(ret.data);
    rd_cpar  = check_parity(ret.check, ret.severity) ^ ($urandom_range(99) < 2);
  endtask

  initial begin
    void'($urandom(32'd31));
    records         = 0;
    releases        = 0;
    watched_records = 0;
    syns            = 0;
    watched_syns    = 0;
    stale_returns   = 0;
    around_start    = '{default: 0};
    window          = 7'($urandom);
    tag_gen         = '0;
    now             = 0;
    rst_n           = 1'b0;
    start           = 1'b0;
    rd_latency      = '0;
    rd_timeout      = '0;
    reread          = '0;
    ecc_on          = 1'b0;
    rd_issue_valid  = 1'b0;
    rd_issue        = '0;
    rd_valid        = 1'b0;
    rd_data         = '0;
    rd_par          = '0;
    rd_tag          = '0;
    rd_check        = '0;
    rd_sev          = SEV_NONE;
    rd_cpar         = 1'b0;
    watch           = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int segment = 0; segment < SEGMENTS; segment++) begin
      // Set up the segment
      rd_latency = LAT_W'($urandom_range(8, 1));
      rd_timeout = TIMEOUT_W'(60);
      reread     = REREAD_W'($urandom_range(3));
      ecc_on     = 1'($urandom_range(1));
      watch      = small_word();
      next_tag   = '0;
      pending.delete();
      tag_gen++;
      start = 1'b1;

      // Send a stale return in the start cycle as drawn
      rd_valid = 1'b0;
      if (window[5]) begin
        drive_stale();
        around_start[5]++;
      end
      @(negedge clk);
      now++;
      start = 1'b0;

      for (int cycle = 0; cycle < SEGMENT_CYCLES; cycle++) begin
        int around;

        // Issue a requested re-read first, else a new read when there is room
        rd_issue_valid = 1'b0;
        rd_issue = '0;
        rd_issue.tag = next_tag;
        if (u_dut.reread_valid) begin
          rd_issue_valid     = 1'b1;
          rd_issue.bank      = u_dut.reread.bank;
          rd_issue.row       = u_dut.reread.row;
          rd_issue.col       = u_dut.reread.col;
          rd_issue.expected  = u_dut.reread.expected;
          rd_issue.compare   = 1'b1;
          rd_issue.reread_ok = 1'b0;
          rd_issue.reread    = 1'b1;
        end else if (u_dut.rd_room && (cycle < SEGMENT_CYCLES - QUIET_CYCLES) && ($urandom_range(
                99
            ) < 50)) begin
          word_addr_t word;
          word               = small_word();
          rd_issue_valid     = 1'b1;
          rd_issue.bank      = word.bank;
          rd_issue.row       = word.row;
          rd_issue.col       = word.col;
          rd_issue.expected  = CW_W'({$urandom, $urandom});
          rd_issue.compare   = ($urandom_range(99) < 85);
          rd_issue.reread_ok = ($urandom_range(99) < 80);
        end
        if (rd_issue_valid) begin
          return_t ret;
          ret     = array_read(rd_issue);
          ret.due = now + 32'(rd_latency);
          ret.tag = next_tag;
          pending.push_back(ret);
          next_tag++;
        end

        // Return the oldest read at its latency. Index 6 of the window is the cycle after the
        // start, index 0 to 4 the last five cycles before the next start.
        around = (cycle == 0) ? 6 : cycle - int'(SEGMENT_CYCLES - 5);
        if ((around < 6) && (segment == SEGMENTS - 1)) around = -1;
        rd_valid = 1'b0;
        if ((pending.size() != 0) && (pending[0].due == now)) begin
          head     = pending.pop_front();
          rd_valid = 1'b1;
          rd_tag   = {tag_gen, head.tag};
          drive_return(head);
        end else if ((around >= 0) && window[around]) begin
          // Send the stale returns drawn for the cycles around a start
          drive_stale();
          around_start[around]++;
        end else if ((around < 0) && ($urandom_range(99) < 5)) begin
          // Send a return of another generation now and then
          drive_stale();
        end
        if (cycle == 0) window = 7'($urandom);

        @(negedge clk);
        now++;
        records += int'(u_dut.fail_valid);
        releases += int'(u_dut.release_valid);
        watched_records += int'(u_dut.record_watched);
        syns += int'(u_dut.syn_valid);
        watched_syns += int'(u_dut.syn_watched);
      end
      if (u_dut.stop) begin
        $display("aq_cmp stopped with error %0d in segment %0d", u_dut.err, segment);
      end
      if ((segment + 1) % 5 == 0) begin
        $display("cmp: %0d segments, %0d releases, %0d records, %0d of the watched word, %0d stale",
                 segment + 1, releases, records, watched_records, stale_returns);
        $display("cmp: %0d syndrome events, %0d of the watched word", syns, watched_syns);
        $display("cmp: stale returns at -5 to 1 cycles from a start: %0d %0d %0d %0d %0d %0d %0d",
                 around_start[0], around_start[1], around_start[2], around_start[3],
                 around_start[4], around_start[5], around_start[6]);
      end
    end

    // Require releases, records and stale returns in each cycle around a start to have been checked
    fewest_around = around_start[0];
    foreach (around_start[k]) if (around_start[k] < fewest_around) fewest_around = around_start[k];
    if ((releases < 1000) || (records < 100) || (watched_records < 10) || (stale_returns < 100)
        || (syns < 100) || (watched_syns < 10) || (fewest_around < 3)) begin
      $display("cmp: too few events checked");
      $display("0 passed, 1 failed");
      $fatal(1);
    end
    $display("1 passed, 0 failed");
    $finish;
  end

endmodule
