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

  typedef enum logic [2:0] {
    ACC_IDLE    = 3'd0,
    ACC_EXEC    = 3'd1,
    ACC_PROG    = 3'd2,
    ACC_PROG_RD = 3'd3,
    ACC_RBUS    = 3'd4,
    ACC_RESP    = 3'd5
  } acc_state_e;

  typedef enum logic [1:0] {
    WIN_REPAIR  = 2'd0,
    WIN_CHANNEL = 2'd1,
    WIN_ANALYZE = 2'd2
  } window_e;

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

  localparam int unsigned RBUS_WAIT_W = 8;
  localparam int unsigned W1_W = (CHANNELS > 5) ? CHANNELS : 5;
  localparam int unsigned WIN_CH_W = (CHANNELS > 1) ? CH_W : 1;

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
  logic [CHANNELS-1:0] ch_fault_r;

  // Configuration and program window
  cfg_t cfg_r;
  logic [REG_DW-1:0] cfg_rdata;
  logic cfg_hit;
  logic [PC_W-1:0] prog_addr_r;
  logic [3:0][REG_DW-1:0] prog_wdata_r;
  logic [15:0] bound_hi_r;
  logic [REG_DW-1:0] gfail_hi_r;

  // Access engine
  acc_state_e acc_state_r;
  logic from_tap_r;
  logic tap_waited_r;
  logic op_write_r;
  logic [REG_AW-1:0] op_addr_r;
  logic [REG_DW-1:0] op_wdata_r;
  logic [3:0] op_strb_r;
  logic [REG_DW-1:0] rsp_rdata_r;
  logic rsp_err_r;
  logic done;
  logic grant_tap;
  logic grant_apb;
  logic [REG_DW-1:0] wmask;
  logic [W1_W-1:0] wbits;
  logic [REG_DW-1:0] cfg_value;
  logic [1:0] prog_word_r;
  logic prog_req_r;
  logic prog_write_r;

  // Window access
  logic rbus_valid_r;
  window_e rbus_window_r;
  logic [WIN_CH_W-1:0] rbus_ch_r;
  logic [RBUS_WAIT_W-1:0] rbus_wait_r;
  rbus_rsp_t rbus_rsp;
  rbus_req_t rbus_req;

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

  // Merge a write by byte lane
  function automatic logic [REG_DW-1:0] merge(input logic [REG_DW-1:0] old_value,
                                              input logic [REG_DW-1:0] new_value,
                                              input logic [REG_DW-1:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  assign busy = (eng_state_r != ENG_IDLE);

  // Commands also wait for the fuse records read back after reset
  assign cmd_locked = busy || i_rep_loading;

  // Arbitrate between the ports
  assign grant_tap = (acc_state_r == ACC_IDLE) && i_tap_valid && (tap_waited_r || !i_apb_valid);
  assign grant_apb = (acc_state_r == ACC_IDLE) && i_apb_valid && !grant_tap;

  // Decode the latched address
  assign aligned = (op_addr_r[1:0] == 2'b00);
  assign win_ch = op_addr_r[11:8];
  assign is_global = aligned && (op_addr_r[15:7] == 9'h000);
  assign is_cfg = aligned && (op_addr_r[15:6] == 10'h002);
  assign is_repair = aligned && (op_addr_r[15:8] == 8'h01);
  assign is_chan = aligned && (op_addr_r[15:12] == 4'h1) && (32'(win_ch) < CHANNELS);
  assign is_ana = aligned && (op_addr_r[15:12] == 4'h2) && (32'(win_ch) < CHANNELS);

  assign wmask = {{8{op_strb_r[3]}}, {8{op_strb_r[2]}}, {8{op_strb_r[1]}}, {8{op_strb_r[0]}}};
  assign wbits = op_wdata_r[W1_W-1:0] & wmask[W1_W-1:0];
  assign cfg_value = merge(local_rdata, op_wdata_r, wmask);

  assign ctrl_bits = wbits[4:0];
  assign ctrl_cmds = {ctrl_bits[4], ctrl_bits[3], ctrl_bits[0]};
  assign ctrl_multi = (ctrl_cmds != 3'b000) && ((ctrl_cmds & (ctrl_cmds - 3'd1)) != 3'b000);
  assign ctrl_write = (acc_state_r == ACC_EXEC) && op_write_r && is_global &&
      (op_addr_r[7:0] == REG_CTRL[7:0]);

  // Read the local registers
  always_comb begin
    local_rdata = '0;
    local_hit   = 1'b1;
    local_ro    = 1'b0;
    if (is_global) begin
      unique case (op_addr_r[7:0])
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
        REG_PROG_ADDR[7:0]: local_rdata = REG_DW'(prog_addr_r);
        REG_PROG_WDATA0[7:0]: local_rdata = prog_wdata_r[0];
        8'h28: local_rdata = prog_wdata_r[1];
        8'h2C: local_rdata = prog_wdata_r[2];
        REG_PROG_WDATA3[7:0]: local_rdata = prog_wdata_r[3];
        REG_BOUND_LO[7:0]: begin
          local_rdata = i_bound[31:0];
          local_ro = 1'b1;
        end
        REG_BOUND_HI[7:0]: begin
          local_rdata = REG_DW'(bound_hi_r);
          local_ro = 1'b1;
        end
        REG_GFAIL_LO[7:0]: begin
          local_rdata = i_gfail[31:0];
          local_ro = 1'b1;
        end
        REG_GFAIL_HI[7:0]: begin
          local_rdata = gfail_hi_r;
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

  // Select the answering window
  always_comb begin
    unique case (rbus_window_r)
      WIN_CHANNEL: rbus_rsp = i_ch_rbus[rbus_ch_r];
      WIN_ANALYZE: rbus_rsp = i_ana_rbus[rbus_ch_r];
      default:     rbus_rsp = i_rep_rbus;
    endcase
  end

  // Detect channels that end in error
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      ch_fault[c] = cfg_r.chan_enable[c] &&
          ((i_ch_state[c] == CH_ERROR) || (i_ch_state[c] == CH_HUNG));
    end
  end

  // Report a fuse load that ends badly as a repair error, in the cycle LOADING falls
  assign load_failed = rep_loading_r && !i_rep_loading && (i_rep_err != REP_OK);

  // Collect error events
  always_comb begin
    err_set   = '0;
    err_clear = ctrl_write && ctrl_bits[2];
    if (i_chk_done && (i_chk_err != CHK_OK) && (eng_state_r == ENG_CHECKING)) begin
      err_set[ERR_CHECK-16] = 1'b1;
    end
    if (|(ch_fault & ~ch_fault_r)) begin
      err_set[ERR_CHAN-16] = 1'b1;
    end
    if (i_rep_done && (i_rep_err != REP_OK) && (eng_state_r == ENG_REPAIRING)) begin
      err_set[ERR_REPAIR-16] = 1'b1;
    end
    if (load_failed) begin
      err_set[ERR_REPAIR-16] = 1'b1;
    end
    if ((acc_state_r == ACC_EXEC) && op_write_r && busy) begin
      if (is_cfg && local_hit) begin
        err_set[ERR_WRITE-16] = 1'b1;
      end
      if (is_global && (op_addr_r[7:0] >= REG_PROG_WDATA0[7:0]) &&
          (op_addr_r[7:0] <= REG_PROG_WDATA3[7:0])) begin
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
      ch_fault_r      <= '0;
      rep_loading_r   <= 1'b0;
    end else begin
      start_r       <= 1'b0;
      test_start_r  <= 1'b0;
      abort_r       <= 1'b0;
      chan_abort_r  <= '0;
      rep_soft_r    <= 1'b0;
      rep_fuse_r    <= 1'b0;
      ch_fault_r    <= ch_fault;
      err_flags_r   <= err_flags_nxt;
      rep_loading_r <= i_rep_loading;

      // Write the IRQ and channel abort registers. A W1C clear comes first,
      // so an event in the same cycle still sets its bit.
      if ((acc_state_r == ACC_EXEC) && op_write_r && is_global) begin
        unique case (op_addr_r[7:0])
          REG_IRQ_ENABLE[7:0]: irq_enable_r <= cfg_value[IRQ_W-1:0];
          REG_IRQ_STATUS[7:0]: irq_status_r <= irq_status_r & ~wbits[IRQ_W-1:0];
          REG_CHAN_ABORT[7:0]: chan_abort_r <= wbits[CHANNELS-1:0];
          default: ;
        endcase
      end

      // Follow the checker, dispatcher and repair interface
      unique case (eng_state_r)
        ENG_CHECKING: begin
          if (i_chk_done) begin
            abort_pending_r <= 1'b0;
            if (i_chk_err == CHK_OK) begin
              eng_state_r  <= ENG_RUNNING;
              test_start_r <= 1'b1;
              abort_r      <= abort_pending_r;
            end else begin
              eng_state_r <= ENG_IDLE;
              check_fail_r <= 1'b1;
              chk_err_r <= i_chk_err;
              chk_pc_r <= i_chk_err_pc;
              irq_status_r[IRQ_CHECK] <= 1'b1;
            end
          end
        end
        ENG_RUNNING: begin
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
      if (err_clear && !(i_chk_done && (eng_state_r == ENG_CHECKING))) begin
        chk_err_r <= CHK_OK;
        chk_pc_r  <= '0;
      end
      if (ctrl_write) begin
        if (ctrl_bits[1]) begin
          abort_r <= 1'b1;
          if (eng_state_r == ENG_CHECKING) begin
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
      .i_write ((acc_state_r == ACC_EXEC) && op_write_r && is_cfg && !busy),
      .i_offset(op_addr_r[7:0]),
      .i_wdata (op_wdata_r),
      .i_wmask (wmask),
      .o_rdata (cfg_rdata),
      .o_hit   (cfg_hit),
      .o_cfg   (cfg_r)
  );

  // Access engine
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_state_r   <= ACC_IDLE;
      from_tap_r    <= 1'b0;
      tap_waited_r  <= 1'b0;
      rsp_err_r     <= 1'b0;
      rsp_rdata_r   <= '0;
      prog_addr_r   <= '0;
      prog_wdata_r  <= '0;
      prog_word_r   <= '0;
      prog_req_r    <= 1'b0;
      prog_write_r  <= 1'b0;
      bound_hi_r    <= '0;
      gfail_hi_r    <= '0;
      rbus_valid_r  <= 1'b0;
      rbus_window_r <= WIN_REPAIR;
      rbus_ch_r     <= '0;
      rbus_wait_r   <= '0;
    end else begin
      unique case (acc_state_r)
        ACC_IDLE: begin
          if (grant_tap || grant_apb) begin
            from_tap_r   <= grant_tap;
            tap_waited_r <= grant_apb && i_tap_valid;
            acc_state_r  <= ACC_EXEC;
          end
        end

        ACC_EXEC: begin
          rsp_err_r   <= 1'b0;
          rsp_rdata_r <= '0;
          acc_state_r <= ACC_RESP;

          if (is_repair || is_chan || is_ana) begin
            // Forward to a window
            if (op_write_r && (op_strb_r != 4'hF)) begin
              rsp_err_r <= 1'b1;
            end else begin
              rbus_valid_r <= 1'b1;
              rbus_window_r <= is_repair ? WIN_REPAIR : (is_chan ? WIN_CHANNEL : WIN_ANALYZE);
              rbus_ch_r <= WIN_CH_W'(win_ch);
              rbus_wait_r <= '0;
              acc_state_r <= ACC_RBUS;
            end
          end else if (!local_hit && !(is_global && (op_addr_r[7:0] >= REG_PROG_RDATA0[7:0]) &&
                                       (op_addr_r[7:0] <= REG_PROG_RDATA3[7:0]))) begin
            rsp_err_r <= 1'b1;
          end else if (!op_write_r) begin
            // Read a local register or the program store
            if (is_global && (op_addr_r[7:0] >= REG_PROG_RDATA0[7:0]) &&
                (op_addr_r[7:0] <= REG_PROG_RDATA3[7:0])) begin
              prog_word_r  <= 2'(op_addr_r[7:2] - REG_PROG_RDATA0[7:2]);
              prog_req_r   <= 1'b1;
              prog_write_r <= 1'b0;
              acc_state_r  <= ACC_PROG;
            end else begin
              rsp_rdata_r <= local_rdata;
            end
            if (is_global && (op_addr_r[7:0] == REG_BOUND_LO[7:0])) begin
              bound_hi_r <= i_bound[BOUND_W-1:32];
            end
            if (is_global && (op_addr_r[7:0] == REG_GFAIL_LO[7:0])) begin
              gfail_hi_r <= i_gfail[CNT_W-1:32];
            end
          end else if (local_ro || (is_global && (op_addr_r[7:0] >= REG_PROG_RDATA0[7:0]) &&
                                    (op_addr_r[7:0] <= REG_PROG_RDATA3[7:0]))) begin
            rsp_err_r <= 1'b1;
          end else if (is_cfg) begin
            rsp_err_r <= busy;
          end else if (op_addr_r[7:0] == REG_CTRL[7:0]) begin
            rsp_err_r <= !ctrl_bits[1] && (ctrl_multi || (cmd_locked && (ctrl_cmds != 3'b000)));
          end else if (op_addr_r[7:0] == REG_PROG_ADDR[7:0]) begin
            prog_addr_r <= PC_W'(merge(REG_DW'(prog_addr_r), op_wdata_r, wmask));
          end else if ((op_addr_r[7:0] >= REG_PROG_WDATA0[7:0]) &&
                       (op_addr_r[7:0] <= REG_PROG_WDATA3[7:0])) begin
            // Stage program words, and write the store on the last one
            if (busy) begin
              rsp_err_r <= 1'b1;
            end else begin
              prog_wdata_r[op_addr_r[3:2]-2'd1] <= cfg_value;
              if (op_addr_r[7:0] == REG_PROG_WDATA3[7:0]) begin
                prog_req_r   <= 1'b1;
                prog_write_r <= 1'b1;
                acc_state_r  <= ACC_PROG;
              end
            end
          end
        end

        ACC_PROG: begin
          if (i_prog_gnt) begin
            prog_req_r <= 1'b0;
            if (prog_write_r) begin
              prog_addr_r <= prog_addr_r + 1'b1;
              acc_state_r <= ACC_RESP;
            end else begin
              acc_state_r <= ACC_PROG_RD;
            end
          end
        end

        ACC_PROG_RD: begin
          if (i_prog_rvalid) begin
            rsp_rdata_r <= i_prog_rdata[prog_word_r*REG_DW+:REG_DW];
            if (prog_word_r == 2'd3) begin
              prog_addr_r <= prog_addr_r + 1'b1;
            end
            acc_state_r <= ACC_RESP;
          end
        end

        ACC_RBUS: begin
          rbus_wait_r <= rbus_wait_r + 1'b1;
          if (rbus_rsp.ready) begin
            rbus_valid_r <= 1'b0;
            rsp_err_r    <= rbus_rsp.err;
            rsp_rdata_r  <= rbus_rsp.err ? '0 : rbus_rsp.rdata;
            acc_state_r  <= ACC_RESP;
          end else if (rbus_wait_r == '1) begin
            rbus_valid_r <= 1'b0;
            rsp_err_r    <= 1'b1;
            rsp_rdata_r  <= '0;
            acc_state_r  <= ACC_RESP;
          end
        end

        ACC_RESP: acc_state_r <= ACC_IDLE;

        default: acc_state_r <= ACC_IDLE;
      endcase
    end
  end

  // Latch the granted access
  always_ff @(posedge clk) begin
    if (grant_tap) begin
      op_write_r <= i_tap_write;
      op_addr_r  <= i_tap_addr;
      op_wdata_r <= i_tap_wdata;
      op_strb_r  <= 4'hF;
    end else if (grant_apb) begin
      op_write_r <= i_apb_write;
      op_addr_r  <= i_apb_addr;
      op_wdata_r <= i_apb_wdata;
      op_strb_r  <= i_apb_strb;
    end
  end

  // Drive the windows
  assign rbus_req.valid = 1'b0;
  assign rbus_req.write = op_write_r;
  assign rbus_req.addr  = op_addr_r[7:0];
  assign rbus_req.wdata = op_wdata_r;

  always_comb begin
    o_rep_rbus = rbus_req;
    o_rep_rbus.valid = rbus_valid_r && (rbus_window_r == WIN_REPAIR);
    for (int c = 0; c < CHANNELS; c++) begin
      o_ch_rbus[c] = rbus_req;
      o_ch_rbus[c].valid = rbus_valid_r && (rbus_window_r == WIN_CHANNEL) &&
          (rbus_ch_r == WIN_CH_W'(c));
      o_ana_rbus[c] = rbus_req;
      o_ana_rbus[c].valid = rbus_valid_r && (rbus_window_r == WIN_ANALYZE) &&
          (rbus_ch_r == WIN_CH_W'(c));
    end
  end

  // Answer the ports
  // Answer in the response cycle, so the port drops its request before the
  // next arbitration
  assign done = (acc_state_r == ACC_RESP);
  assign o_apb_done = done && !from_tap_r;
  assign o_apb_err = rsp_err_r;
  assign o_apb_rdata = rsp_rdata_r;
  assign o_tap_done = done && from_tap_r;
  assign o_tap_err = rsp_err_r;
  assign o_tap_rdata = rsp_rdata_r;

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
  assign o_prog_req = prog_req_r;
  assign o_prog_write = prog_write_r;
  assign o_prog_addr = prog_addr_r;
  assign o_prog_wdata = prog_wdata_r;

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
  a_prog_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (prog_req_r && !i_prog_gnt) |=> (prog_req_r && $stable(
      {prog_write_r, prog_addr_r, prog_wdata_r}
  )));
  a_load_error_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
                   load_failed |=> (err_flags_r[ERR_REPAIR-16] && (rep_err_r == $past(
      i_rep_err
  ))));
  a_load_before_commands :
  assert property (@(posedge clk) disable iff (!rst_n)
                   load_failed |-> (eng_state_r != ENG_REPAIRING));
  a_rbus_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (rbus_valid_r && !rbus_rsp.ready && (rbus_wait_r != '1)) |=> rbus_valid_r);
`endif

endmodule
