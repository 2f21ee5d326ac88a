// Register file and engine state

module aq_regs
  import aq_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     i_apb_valid,
    input  logic                     i_apb_write,
    input  logic      [  REG_AW-1:0] i_apb_addr,
    input  logic      [  REG_DW-1:0] i_apb_wdata,
    input  logic      [         3:0] i_apb_strb,
    output logic                     o_apb_done,
    output logic                     o_apb_err,
    output logic      [  REG_DW-1:0] o_apb_rdata,
    input  logic                     i_tap_valid,
    input  logic                     i_tap_write,
    input  logic      [  REG_AW-1:0] i_tap_addr,
    input  logic      [  REG_DW-1:0] i_tap_wdata,
    output logic                     o_tap_done,
    output logic                     o_tap_err,
    output logic      [  REG_DW-1:0] o_tap_rdata,
    output cfg_t                     o_cfg,
    output logic                     o_start,
    output logic                     o_test_start,
    output logic                     o_abort,
    output logic      [CHANNELS-1:0] o_chan_abort,
    output logic                     o_rep_soft,
    output logic                     o_rep_fuse,
    output logic                     o_irq,
    output logic                     o_busy,
    output logic                     o_test_done,
    output logic                     o_prog_req,
    output logic                     o_prog_write,
    output logic      [    PC_W-1:0] o_prog_addr,
    output logic      [  INSN_W-1:0] o_prog_wdata,
    input  logic                     i_prog_gnt,
    input  logic                     i_prog_rvalid,
    input  logic      [  INSN_W-1:0] i_prog_rdata,
    input  logic                     i_chk_done,
    input  chk_err_e                 i_chk_err,
    input  logic      [    PC_W-1:0] i_chk_err_pc,
    input  logic      [ BOUND_W-1:0] i_bound,
    input  logic                     i_disp_done,
    input  logic      [   CNT_W-1:0] i_gfail,
    input  ch_state_e [CHANNELS-1:0] i_ch_state,
    input  logic                     i_rep_done,
    input  rep_err_e                 i_rep_err,
    input  logic                     i_rep_loading,
    output rbus_req_t                o_rep_rbus,
    input  rbus_rsp_t                i_rep_rbus,
    output rbus_req_t [CHANNELS-1:0] o_ch_rbus,
    input  rbus_rsp_t [CHANNELS-1:0] i_ch_rbus,
    output rbus_req_t [CHANNELS-1:0] o_ana_rbus,
    input  rbus_rsp_t [CHANNELS-1:0] i_ana_rbus
);

  typedef enum logic [1:0] {
    ENG_IDLE      = 2'd0,
    ENG_CHECKING  = 2'd1,
    ENG_RUNNING   = 2'd2,
    ENG_REPAIRING = 2'd3
  } eng_state_e;

  // ERROR register bits
  localparam int unsigned ERR_CHECK = 16;
  localparam int unsigned ERR_START = 17;
  localparam int unsigned ERR_WRITE = 18;
  localparam int unsigned ERR_PROG = 19;
  localparam int unsigned ERR_CHAN = 20;
  localparam int unsigned ERR_REPAIR = 21;
  localparam int unsigned ERR_FLAGS = 6;

  // IRQ bits
  localparam int unsigned IRQ_TEST = 0;
  localparam int unsigned IRQ_CHECK = 1;
  localparam int unsigned IRQ_REPAIR = 2;
  localparam int unsigned IRQ_ERROR = 3;
  localparam int unsigned IRQ_W = 4;

  localparam int unsigned W1_W = (CHANNELS > 5) ? CHANNELS : 5;

  // Engine state
  eng_state_e eng_state_r;
  logic test_done_r;
  logic check_fail_r;
  logic repair_done_r;
  rep_err_e rep_err_r;
  logic abort_pending_r;
  logic start_r;
  logic test_start_r;
  logic abort_r;
  logic [CHANNELS-1:0] chan_abort_r;
  logic rep_soft_r;
  logic rep_fuse_r;
  logic busy;
  logic cmd_locked;
  logic rep_loading_r;
  logic load_failed;

  // Error and interrupt
  chk_err_e chk_err_r;
  logic [PC_W-1:0] chk_pc_r;
  logic [ERR_FLAGS-1:0] err_flags_r;
  logic [ERR_FLAGS-1:0] err_flags_nxt;
  logic [ERR_FLAGS-1:0] err_set;
  logic err_clear;
  logic [IRQ_W-1:0] irq_enable_r;
  logic [IRQ_W-1:0] irq_status_r;
  logic irq_r;
  logic [CHANNELS-1:0] ch_fault;
  logic [CHANNELS-1:0] ch_running_r;
  logic check_failing;

  // Configuration and program window
  cfg_t cfg_r;
  logic [REG_DW-1:0] cfg_rdata;
  logic cfg_hit;
  logic [PC_W-1:0] prog_addr;
  logic [3:0][REG_DW-1:0] prog_wdata;
  logic [15:0] bound_hi;
  logic [REG_DW-1:0] gfail_hi;

  // Latched access
  logic exec;
  logic op_write;
  logic [REG_AW-1:0] op_addr;
  logic [REG_DW-1:0] op_wdata;
  logic [REG_DW-1:0] wmask;
  logic [W1_W-1:0] wbits;
  logic [IRQ_W-1:0] irq_enable_value;

  // Decode
  logic is_global;
  logic is_cfg;
  logic is_repair;
  logic is_chan;
  logic is_ana;
  logic aligned;
  logic [3:0] win_ch;
  logic [REG_DW-1:0] local_rdata;
  logic local_hit;
  logic local_ro;

  // Control write
  logic [4:0] ctrl_bits;
  logic [2:0] ctrl_cmds;
  logic ctrl_multi;
  logic ctrl_write;
  logic ctrl_refused;

  // Merge a write by byte lane
  function automatic logic [REG_DW-1:0] merge(input logic [REG_DW-1:0] old_value,
                                              input logic [REG_DW-1:0] new_value,
                                              input logic [REG_DW-1:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  assign busy = (eng_state_r != ENG_IDLE);

  // Commands also wait for the fuse records read back after reset
  assign cmd_locked = busy || i_rep_loading;

  // Serve the APB and TAP ports and the windows
  aq_regs_access u_access (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_apb_valid   (i_apb_valid),
      .i_apb_write   (i_apb_write),
      .i_apb_addr    (i_apb_addr),
      .i_apb_wdata   (i_apb_wdata),
      .i_apb_strb    (i_apb_strb),
      .o_apb_done    (o_apb_done),
      .o_apb_err     (o_apb_err),
      .o_apb_rdata   (o_apb_rdata),
      .i_tap_valid   (i_tap_valid),
      .i_tap_write   (i_tap_write),
      .i_tap_addr    (i_tap_addr),
      .i_tap_wdata   (i_tap_wdata),
      .o_tap_done    (o_tap_done),
      .o_tap_err     (o_tap_err),
      .o_tap_rdata   (o_tap_rdata),
      .o_exec        (exec),
      .o_op_write    (op_write),
      .o_op_addr     (op_addr),
      .o_op_wdata    (op_wdata),
      .o_wmask       (wmask),
      .i_global      (is_global),
      .i_cfg         (is_cfg),
      .i_repair      (is_repair),
      .i_chan        (is_chan),
      .i_ana         (is_ana),
      .i_win_ch      (win_ch[CH_W-1:0]),
      .i_local_rdata (local_rdata),
      .i_local_hit   (local_hit),
      .i_local_ro    (local_ro),
      .i_busy        (busy),
      .i_ctrl_refused(ctrl_refused),
      .o_prog_req    (o_prog_req),
      .o_prog_write  (o_prog_write),
      .o_prog_addr   (prog_addr),
      .o_prog_wdata  (prog_wdata),
      .i_prog_gnt    (i_prog_gnt),
      .i_prog_rvalid (i_prog_rvalid),
      .i_prog_rdata  (i_prog_rdata),
      .i_bound       (i_bound),
      .i_gfail       (i_gfail),
      .o_bound_hi    (bound_hi),
      .o_gfail_hi    (gfail_hi),
      .o_rep_rbus    (o_rep_rbus),
      .i_rep_rbus    (i_rep_rbus),
      .o_ch_rbus     (o_ch_rbus),
      .i_ch_rbus     (i_ch_rbus),
      .o_ana_rbus    (o_ana_rbus),
      .i_ana_rbus    (i_ana_rbus)
  );

  // Decode the latched address
  assign aligned = (op_addr[1:0] == 2'b00);
  assign win_ch = op_addr[11:8];
  assign is_global = aligned && (op_addr[15:7] == 9'h000);
  assign is_cfg = aligned && (op_addr[15:6] == 10'h002);
  assign is_repair = aligned && (op_addr[15:8] == 8'h01);
  assign is_chan = aligned && (op_addr[15:12] == 4'h1) && (32'(win_ch) < CHANNELS);
  assign is_ana = aligned && (op_addr[15:12] == 4'h2) && (32'(win_ch) < CHANNELS);

  assign wbits = op_wdata[W1_W-1:0] & wmask[W1_W-1:0];
  assign irq_enable_value = IRQ_W'(merge(local_rdata, op_wdata, wmask));

  assign ctrl_bits = wbits[4:0];
  assign ctrl_cmds = {ctrl_bits[4], ctrl_bits[3], ctrl_bits[0]};
  assign ctrl_multi = (ctrl_cmds != 3'b000) && ((ctrl_cmds & (ctrl_cmds - 3'd1)) != 3'b000);
  assign ctrl_write = exec && op_write && is_global && (op_addr[7:0] == REG_CTRL[7:0]);
  assign ctrl_refused = !ctrl_bits[1] && (ctrl_multi || (cmd_locked && (ctrl_cmds != 3'b000)));

  // Read the local registers
  always_comb begin
    local_rdata = '0;
    local_hit   = 1'b1;
    local_ro    = 1'b0;
    if (is_global) begin
      unique case (op_addr[7:0])
        REG_ID[7:0]: begin
          local_rdata = {8'(BANKS), 8'(DATA_W), 8'(CHANNELS), BUILD_CODE};
          local_ro = 1'b1;
        end
        REG_CTRL[7:0]: local_rdata = '0;
        REG_STATUS[7:0]: begin
          local_rdata = {
            20'h0, rep_err_r, 2'b00, repair_done_r, check_fail_r, test_done_r, busy, eng_state_r
          };
          local_ro = 1'b1;
        end
        REG_ERROR[7:0]: begin
          local_rdata = {10'h0, err_flags_r, 2'b00, chk_err_r[4], chk_pc_r, chk_err_r[3:0]};
          local_ro = 1'b1;
        end
        REG_IRQ_ENABLE[7:0]: local_rdata = REG_DW'(irq_enable_r);
        REG_IRQ_STATUS[7:0]: local_rdata = REG_DW'(irq_status_r);
        REG_CHAN_ENDED[7:0]: begin
          for (int c = 0; c < CHANNELS; c++) begin
            local_rdata[c] = (i_ch_state[c] == CH_DONE) || (i_ch_state[c] == CH_ABORTED) ||
                (i_ch_state[c] == CH_ERROR) || (i_ch_state[c] == CH_HUNG);
          end
          local_ro = 1'b1;
        end
        REG_CHAN_ABORT[7:0]: local_rdata = '0;
        REG_PROG_ADDR[7:0]: local_rdata = REG_DW'(prog_addr);
        REG_PROG_WDATA0[7:0]: local_rdata = prog_wdata[0];
        8'h28: local_rdata = prog_wdata[1];
        8'h2C: local_rdata = prog_wdata[2];
        REG_PROG_WDATA3[7:0]: local_rdata = prog_wdata[3];
        REG_BOUND_LO[7:0]: begin
          local_rdata = i_bound[31:0];
          local_ro = 1'b1;
        end
        REG_BOUND_HI[7:0]: begin
          local_rdata = REG_DW'(bound_hi);
          local_ro = 1'b1;
        end
        REG_GFAIL_LO[7:0]: begin
          local_rdata = i_gfail[31:0];
          local_ro = 1'b1;
        end
        REG_GFAIL_HI[7:0]: begin
          local_rdata = gfail_hi;
          local_ro = 1'b1;
        end
        REG_VERSION[7:0]: begin
          local_rdata = {16'h0, VERSION_MAJOR, VERSION_MINOR};
          local_ro = 1'b1;
        end
        default: local_hit = 1'b0;
      endcase
    end else if (is_cfg) begin
      local_rdata = cfg_rdata;
      local_hit   = cfg_hit;
    end else begin
      local_hit = 1'b0;
    end
  end

  // Detect channels of the test that leave running in error. The shown state
  // follows the enable mask, so a change of the mask alone must not count.
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      ch_fault[c] = ch_running_r[c] &&
          ((i_ch_state[c] == CH_ERROR) || (i_ch_state[c] == CH_HUNG));
    end
  end

  assign check_failing = i_chk_done && (i_chk_err != CHK_OK) && (eng_state_r == ENG_CHECKING);

  // Report a fuse load that ends badly as a repair error, in the cycle LOADING falls
  assign load_failed = rep_loading_r && !i_rep_loading && (i_rep_err != REP_OK);

  // Collect error events
  always_comb begin
    err_set   = '0;
    err_clear = ctrl_write && ctrl_bits[2];
    if (check_failing) begin
      err_set[ERR_CHECK-16] = 1'b1;
    end
    if (|ch_fault) begin
      err_set[ERR_CHAN-16] = 1'b1;
    end
    if (i_rep_done && (i_rep_err != REP_OK) && (eng_state_r == ENG_REPAIRING)) begin
      err_set[ERR_REPAIR-16] = 1'b1;
    end
    if (load_failed) begin
      err_set[ERR_REPAIR-16] = 1'b1;
    end
    if (exec && op_write && busy) begin
      if (is_cfg && local_hit) begin
        err_set[ERR_WRITE-16] = 1'b1;
      end
      if (is_global && (op_addr[7:0] >= REG_PROG_WDATA0[7:0]) &&
          (op_addr[7:0] <= REG_PROG_WDATA3[7:0])) begin
        err_set[ERR_PROG-16] = 1'b1;
      end
    end
    if (ctrl_write && !ctrl_bits[1]) begin
      if (ctrl_multi) begin
        err_set[ERR_WRITE-16] = 1'b1;
      end else if (cmd_locked && ctrl_bits[0]) begin
        err_set[ERR_START-16] = 1'b1;
      end else if (cmd_locked && (ctrl_bits[3] || ctrl_bits[4])) begin
        err_set[ERR_WRITE-16] = 1'b1;
      end
    end
    err_flags_nxt = (err_clear ? '0 : err_flags_r) | err_set;
  end

  // Engine state, commands and status
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eng_state_r     <= ENG_IDLE;
      test_done_r     <= 1'b0;
      check_fail_r    <= 1'b0;
      repair_done_r   <= 1'b0;
      rep_err_r       <= REP_OK;
      abort_pending_r <= 1'b0;
      start_r         <= 1'b0;
      test_start_r    <= 1'b0;
      abort_r         <= 1'b0;
      chan_abort_r    <= '0;
      rep_soft_r      <= 1'b0;
      rep_fuse_r      <= 1'b0;
      chk_err_r       <= CHK_OK;
      chk_pc_r        <= '0;
      err_flags_r     <= '0;
      irq_enable_r    <= '0;
      irq_status_r    <= '0;
      irq_r           <= 1'b0;
      ch_running_r    <= '0;
      rep_loading_r   <= 1'b0;
    end else begin
      start_r       <= 1'b0;
      test_start_r  <= 1'b0;
      abort_r       <= 1'b0;
      chan_abort_r  <= '0;
      rep_soft_r    <= 1'b0;
      rep_fuse_r    <= 1'b0;
      for (int c = 0; c < CHANNELS; c++) begin
        ch_running_r[c] <= (i_ch_state[c] == CH_RUNNING);
      end
      err_flags_r   <= err_flags_nxt;
      rep_loading_r <= i_rep_loading;

      // Write the IRQ and channel abort registers. A W1C clear comes first,
      // so an event in the same cycle still sets its bit.
      if (exec && op_write && is_global) begin
        unique case (op_addr[7:0])
          REG_IRQ_ENABLE[7:0]: irq_enable_r <= irq_enable_value;
          REG_IRQ_STATUS[7:0]: irq_status_r <= irq_status_r & ~wbits[IRQ_W-1:0];
          REG_CHAN_ABORT[7:0]: chan_abort_r <= wbits[CHANNELS-1:0];
          default: ;
        endcase
      end

      // Follow the checker, dispatcher and repair interface
      unique case (eng_state_r)
        ENG_CHECKING: begin
          if (i_chk_done) begin
            if (i_chk_err == CHK_OK) begin
              eng_state_r  <= ENG_RUNNING;
              test_start_r <= 1'b1;
            end else begin
              abort_pending_r <= 1'b0;
              eng_state_r <= ENG_IDLE;
              check_fail_r <= 1'b1;
              chk_err_r <= i_chk_err;
              chk_pc_r <= i_chk_err_pc;
              irq_status_r[IRQ_CHECK] <= 1'b1;
            end
          end
        end
        ENG_RUNNING: begin
          // Pass an abort held over the check on a cycle after the start, because a
          // channel drops an abort that comes with its start
          if (abort_pending_r) begin
            abort_pending_r <= 1'b0;
            abort_r <= 1'b1;
          end
          if (i_disp_done) begin
            eng_state_r <= ENG_IDLE;
            test_done_r <= 1'b1;
            irq_status_r[IRQ_TEST] <= 1'b1;
          end
        end
        ENG_REPAIRING: begin
          if (i_rep_done) begin
            eng_state_r <= ENG_IDLE;
            repair_done_r <= 1'b1;
            rep_err_r <= i_rep_err;
            irq_status_r[IRQ_REPAIR] <= 1'b1;
          end
        end
        default: ;
      endcase

      // Show a failed fuse load until a repair command ends
      if (load_failed) begin
        rep_err_r <= i_rep_err;
      end

      // Apply a CTRL write
      if (err_clear && !check_failing) begin
        chk_err_r <= CHK_OK;
        chk_pc_r  <= '0;
      end
      if (ctrl_write) begin
        if (ctrl_bits[1]) begin
          abort_r <= 1'b1;
          if ((eng_state_r == ENG_CHECKING) && !check_failing) begin
            abort_pending_r <= 1'b1;
          end
        end else if (!ctrl_multi && !cmd_locked) begin
          if (ctrl_bits[0]) begin
            eng_state_r  <= ENG_CHECKING;
            start_r      <= 1'b1;
            test_done_r  <= 1'b0;
            check_fail_r <= 1'b0;
          end else if (ctrl_bits[3] || ctrl_bits[4]) begin
            eng_state_r   <= ENG_REPAIRING;
            rep_soft_r    <= ctrl_bits[3];
            rep_fuse_r    <= ctrl_bits[4];
            repair_done_r <= 1'b0;
          end
        end
      end

      // Raise the error interrupt on a new error bit
      if (|(err_flags_nxt & ~err_flags_r)) begin
        irq_status_r[IRQ_ERROR] <= 1'b1;
      end

      irq_r <= |(irq_status_r & irq_enable_r);
    end
  end

  // Configuration registers
  aq_regs_cfg u_cfg (
      .clk     (clk),
      .rst_n   (rst_n),
      .i_write (exec && op_write && is_cfg && !busy),
      .i_offset(op_addr[7:0]),
      .i_wdata (op_wdata),
      .i_wmask (wmask),
      .o_rdata (cfg_rdata),
      .o_hit   (cfg_hit),
      .o_cfg   (cfg_r)
  );

  assign o_cfg = cfg_r;
  assign o_start = start_r;
  assign o_test_start = test_start_r;
  assign o_abort = abort_r;
  assign o_chan_abort = chan_abort_r;
  assign o_rep_soft = rep_soft_r;
  assign o_rep_fuse = rep_fuse_r;
  assign o_irq = irq_r;
  assign o_busy = busy;
  assign o_test_done = test_done_r;
  assign o_prog_addr = prog_addr;
  assign o_prog_wdata = prog_wdata;

`ifndef SYNTHESIS
  a_one_command :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({start_r, rep_soft_r, rep_fuse_r}));
  a_command_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (start_r || rep_soft_r || rep_fuse_r) |-> $past(
      !cmd_locked
  ));
  a_no_cfg_change_busy :
  assert property (@(posedge clk) disable iff (!rst_n) $past(busy) |-> $stable(cfg_r));
  a_load_error_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
                   load_failed |=> (err_flags_r[ERR_REPAIR-16] && (rep_err_r == $past(
      i_rep_err
  ))));
  a_held_abort_after_start :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (test_start_r && abort_pending_r) |=> abort_r);
  a_no_abort_held_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (eng_state_r == ENG_IDLE || eng_state_r == ENG_REPAIRING) |-> !abort_pending_r);
  a_load_before_commands :
  assert property (@(posedge clk) disable iff (!rst_n)
                   load_failed |-> (eng_state_r != ENG_REPAIRING));
`endif

endmodule
