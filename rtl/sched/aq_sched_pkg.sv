// Scheduler types

package aq_sched_pkg;
  import aq_pkg::*;

  localparam int unsigned WINDOW = 8;
  localparam int unsigned WIN_IDX_W = $clog2(WINDOW);
  localparam int unsigned WIN_CNT_W = $clog2(WINDOW + 1);
  localparam int unsigned HOLD_INDEX_W = 6;

  // Window entry
  typedef struct packed {
    chan_op_t                op;
    logic [HOLD_INDEX_W-1:0] hold_index;
  } entry_t;

  typedef enum logic [2:0] {
    MAINT_IDLE       = 3'd0,
    MAINT_REF_PREA   = 3'd1,
    MAINT_REF        = 3'd2,
    MAINT_PAUSE_PREA = 3'd3,
    MAINT_PAUSE      = 3'd4,
    MAINT_START_PREA = 3'd5
  } maint_e;

  typedef enum logic {
    SRC_HEAD   = 1'b0,
    SRC_REREAD = 1'b1
  } col_src_e;

  // Lane registers
  typedef struct packed {
    row_cmd_e          cmd;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  addr;
  } row_slot_t;

  typedef struct packed {
    col_cmd_e  cmd;
    logic      pair;
    logic      partner;
    logic      bypass;
    rd_issue_t issue;
  } col_slot_t;

  function automatic logic is_access(input op_kind_e kind);
    return (kind == OPK_READ) || (kind == OPK_WRITE);
  endfunction

endpackage
