// TAP crossing harness random run

module aq_tap_cdc_formal_tb;
  import aq_pkg::*;

  localparam int unsigned CYCLES = 200000;

  logic clk;
  logic rst_n;
  logic i_trst_n;
  logic i_tck;
  logic i_update;
  logic i_update_write;
  logic [REG_AW-1:0] i_update_addr;
  logic i_done;
  logic i_err;
  logic [REG_DW-1:0] i_rdata;
  int unsigned tck_gap;
  int unsigned tck_period;
  int unsigned engine_wait;
  int unsigned engine_delay;
  int unsigned rst_left;
  int unsigned trst_left;
  int unsigned performed;
  int unsigned not_ready;
  bit          refused;
  int unsigned clean;
  int unsigned resets;
  int unsigned slow;
  int unsigned tap_resets;

  aq_tap_cdc_formal #(
      .TAG_W(32)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_trst_n      (i_trst_n),
      .i_tck         (i_tck),
      .i_update      (i_update),
      .i_update_write(i_update_write),
      .i_update_addr (i_update_addr),
      .i_done        (i_done),
      .i_err         (i_err),
      .i_rdata       (i_rdata)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    void'($urandom(32'd23));
    performed = 0;
    not_ready = 0;
    clean = 0;
    resets = 0;
    slow = 0;
    tap_resets = 0;
    rst_n = 1'b0;
    i_trst_n = 1'b0;
    i_tck = 1'b0;
    i_update = 1'b0;
    i_update_write = 1'b0;
    i_update_addr = '0;
    i_done = 1'b0;
    i_err = 1'b0;
    i_rdata = '0;
    tck_gap = 0;
    tck_period = 4;
    engine_wait = 0;
    engine_delay = 0;
    rst_left = 3;
    trst_left = 3;

    // Drive TCK at 4 to 8 clk cycles, rare resets of either side and a slow engine
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (rst_left != 0) begin
        rst_left--;
      end else if ($urandom_range(499) == 0) begin
        rst_left = $urandom_range(1, 8);
        resets++;
      end
      rst_n = (rst_left == 0);
      if (trst_left != 0) begin
        trst_left--;
      end else if ($urandom_range(799) == 0) begin
        trst_left = $urandom_range(1, 12);
        tap_resets++;
      end
      i_trst_n = (trst_left == 0);

      tck_gap++;
      i_tck = (tck_gap >= tck_period);
      if (i_tck) begin
        tck_gap = 0;
        tck_period = $urandom_range(4, 8);
      end
      i_update = i_tck && ($urandom_range(99) < 60);
      i_update_write = 1'($urandom_range(1));
      i_update_addr = REG_AW'($urandom);

      // Answer an access within the engine limit
      if (u_dut.o_valid && rst_n) begin
        if (engine_wait == 0) begin
          engine_delay = ($urandom_range(3) == 0) ? $urandom_range(8, 47) : $urandom_range(0, 7);
        end
        i_done = (engine_wait >= engine_delay);
        if (i_done && (engine_wait >= 40)) begin
          slow++;
        end
        engine_wait = i_done ? 0 : engine_wait + 1;
      end else begin
        i_done = 1'b0;
        engine_wait = 0;
      end
      i_err   = ($urandom_range(9) == 0);
      i_rdata = $urandom;

      // Count requests that the model TAP answers NOT_READY in this edge
      refused = i_tck && i_trst_n && u_dut.tck_rst_n && !u_dut.ready_sync &&
          ((u_dut.acc_state_r == 2'd1) || ((u_dut.acc_state_r == 2'd2) && !u_dut.ack_sync) ||
           ((u_dut.acc_state_r == 2'd0) && i_update));
      @(posedge clk);
      if (refused) begin
        not_ready++;
      end
      if (u_dut.complete) begin
        performed++;
        if (u_dut.clean_r) begin
          clean++;
        end
      end
      if ((cycle + 1) % 50000 == 0) begin
        $display(
            "tap_cdc: %0d cycles, %0d answered, %0d not ready, %0d slow, %0d resets, %0d TAP resets",
            cycle + 1, performed, not_ready, slow, resets, tap_resets);
      end
    end

    // Require the checks to have fired on every path
    if (performed < 1000 || not_ready < 20 || clean < 1000 || slow < 50 || resets < 50 ||
        tap_resets < 50) begin
      $display("tap_cdc: too few events checked");
      $display("0 passed, 1 failed");
      $fatal(1);
    end
    $display("1 passed, 0 failed");
    $finish;
  end

endmodule
