// Hang isolation harness random run

module aq_disp_hang_formal_tb;

  import aq_pkg::*;

  localparam int unsigned SEGMENTS = 60;
  localparam int unsigned SEGMENT_CYCLES = 400;
  localparam int unsigned HANG_OFF_CYCLES = 9000;

  logic clk;
  logic rst_n;
  logic [CHANNELS-1:0] chan_enable;
  logic lockstep;
  logic [HANG_W-1:0] hang_limit;
  logic start;
  logic abort;
  logic [CHANNELS-1:0] chan_abort;
  logic [CHANNELS-1:0] room;
  logic [CHANNELS-1:0] blocked;
  logic [CHANNELS-1:0] pausing;
  logic [CHANNELS-1:0] ana_done;
  ch_state_e [CHANNELS-1:0] state;
  int unsigned mode[CHANNELS];
  int unsigned end_cycle[CHANNELS];
  int unsigned isolations;
  int unsigned abort_isolations;
  int unsigned cycles;
  int unsigned abort_cycle;
  bit hang_off_test;
  logic [CHANNELS-1:0] abort_mask;
  logic [CHANNELS-1:0] isolate_prev;

  aq_disp_hang_formal u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_chan_enable(chan_enable),
      .i_lockstep   (lockstep),
      .i_hang_limit (hang_limit),
      .i_start      (start),
      .i_abort      (abort),
      .i_chan_abort (chan_abort),
      .i_ch_room    (room),
      .i_ch_blocked (blocked),
      .i_ch_pausing (pausing),
      .i_ch_ana_done(ana_done),
      .i_ch_state   (state)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    void'($urandom(32'd23));
    isolations       = 0;
    abort_isolations = 0;
    rst_n            = 1'b0;
    chan_enable      = '0;
    lockstep         = 1'b0;
    hang_limit       = '0;
    start            = 1'b0;
    abort            = 1'b0;
    chan_abort       = '0;
    room             = '1;
    blocked          = '0;
    pausing          = '0;
    ana_done         = '0;
    state            = '{default: CH_IDLE};
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int segment = 0; segment < SEGMENTS; segment++) begin
      // Pick the mode, the limit and each channel's behaviour
      // Every third test runs with HANG at 0 for more than twice the abort limit, and aborts some
      // channels early in it.
      hang_off_test = (segment % 3 == 2);
      cycles = hang_off_test ? HANG_OFF_CYCLES : SEGMENT_CYCLES;
      chan_enable = CHANNELS'($urandom_range((1 << CHANNELS) - 1, 1));
      lockstep = 1'($urandom);
      hang_limit = ($urandom_range(9) == 0 || hang_off_test) ? '0 : HANG_W'($urandom_range(40, 1));
      abort_cycle = $urandom_range(300, 1);
      abort_mask = CHANNELS'($urandom);
      for (int c = 0; c < CHANNELS; c++) begin
        if (hang_off_test) begin
          mode[c] = ($urandom_range(3) != 0) ? 0 : $urandom_range(2, 1);
        end else begin
          mode[c] = $urandom_range(3);
        end
        end_cycle[c] = $urandom_range(cycles + 100, hang_off_test ? cycles : 100);
      end

      // Start, in some tests with an abort that the channels drop
      start = 1'b1;
      abort = ($urandom_range(3) < (hang_off_test ? 2 : 1));
      @(negedge clk);
      start = 1'b0;
      abort = 1'b0;

      // Drive the channel status lines
      for (int cycle = 0; cycle < cycles; cycle++) begin
        for (int c = 0; c < CHANNELS; c++) begin
          state[c]    = (cycle < end_cycle[c]) ? CH_RUNNING : CH_DONE;
          ana_done[c] = (cycle > end_cycle[c] + 3);
          room[c]     = ($urandom_range(99) < 70);
          unique case (mode[c])
            0: begin
              blocked[c] = 1'b1;
              pausing[c] = 1'b0;
            end
            1: begin
              blocked[c] = ($urandom_range(99) < 85);
              pausing[c] = 1'b0;
            end
            2: begin
              blocked[c] = ($urandom_range(99) < 90);
              pausing[c] = ($urandom_range(99) < 50);
            end
            default: begin
              blocked[c] = ($urandom_range(99) < 10);
              pausing[c] = ($urandom_range(99) < 5);
            end
          endcase
        end
        if (hang_off_test) begin
          chan_abort = (cycle == abort_cycle) ? abort_mask : '0;
          abort = (cycle == abort_cycle + 200) && ($urandom_range(1) == 0);
        end else begin
          chan_abort = ($urandom_range(299) == 0) ? CHANNELS'($urandom) : '0;
          abort = 1'b0;
        end
        isolate_prev = u_dut.ch_isolate;
        @(negedge clk);
        isolations += $countones(u_dut.ch_isolate & ~isolate_prev);
        if (hang_off_test) abort_isolations += $countones(u_dut.ch_isolate & ~isolate_prev);
      end
      abort = 1'b0;
      chan_abort = '0;
      if ((segment + 1) % 20 == 0) begin
        $display("disp_hang: %0d segments, %0d isolations, %0d with HANG at 0 after an abort",
                 segment + 1, isolations, abort_isolations);
      end
    end

    // Require isolation to have happened, also after an abort with HANG at 0
    if (isolations < 10 || abort_isolations < 10) begin
      $display("disp_hang: only %0d isolations, %0d with HANG at 0 after an abort", isolations,
               abort_isolations);
      $display("0 passed, 1 failed");
      $fatal(1);
    end
    $display("1 passed, 0 failed");
    $finish;
  end

endmodule
