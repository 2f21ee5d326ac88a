// Aquileia-MBIST shared package

package aq_pkg;

  // Build selection
`ifdef AQ_BUILD_SMALL
  localparam int unsigned CHANNELS = 4;
  localparam int unsigned DATA_W = 32;
  localparam int unsigned BANKS = 8;
  localparam logic [7:0] BUILD_CODE = 8'h01;
`else
  localparam int unsigned CHANNELS = 16;
  localparam int unsigned DATA_W = 64;
  localparam int unsigned BANKS = 16;
  localparam logic [7:0] BUILD_CODE = 8'h00;
`endif

  // Release
  localparam logic [7:0] VERSION_MAJOR = 8'd1;
  localparam logic [7:0] VERSION_MINOR = 8'd1;

  // On-die ECC codeword
`ifdef AQ_BUILD_SMALL
  localparam int unsigned ECC_K = 7;
`else
  localparam int unsigned ECC_K = 8;
`endif
  localparam int unsigned CW_W = DATA_W + ECC_K;
  localparam int unsigned TC_BIT_W = $clog2(CW_W);
  localparam int unsigned SYN_FIFO_DEPTH = 64;

  // Array geometry
  localparam int unsigned ROW_W = 17;
  localparam int unsigned COL_W = 6;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned CH_W = $clog2(CHANNELS);
  localparam int unsigned PAR_W = DATA_W / 8;
  localparam int unsigned BIT_W = $clog2(DATA_W);
  localparam int unsigned POP_W = $clog2(CW_W + 1);
  localparam int unsigned ROW_PERM_W = 5;
  localparam int unsigned COL_PERM_W = 3;
  localparam int unsigned ROW_BITS_W = 5;
  localparam int unsigned COL_BITS_W = 3;
  localparam int unsigned BANK_FIELD_W = 4;

  // Program store and microcode
  localparam int unsigned PROG_DEPTH = 512;
  localparam int unsigned PC_W = 9;
  localparam int unsigned INSN_W = 128;
  localparam int unsigned LOOP_DEPTH = 4;
  localparam int unsigned LOOP_LEVEL_W = 2;
  localparam int unsigned LOOP_CNT_W = 25;
  localparam int unsigned LOOP_CNT_MAX = 1 << 24;
  localparam int unsigned PAUSE_W = 33;
  localparam int unsigned PAUSE_CNT_W = 32;
  localparam int unsigned PAT_IDX_W = 8;
  localparam int unsigned CLASS_W = 4;
  localparam int unsigned CLASSES = 16;
  localparam int unsigned MAX_OPS = 16;
  localparam int unsigned OP_IDX_W = 4;
  localparam int unsigned OPS_PER_WORD = 4;
  localparam int unsigned MAX_EXT_WORDS = 3;
  localparam int unsigned REPEAT_W = 4;
  localparam int unsigned BOUND_W = 48;
  localparam int unsigned EULER4_NODES = 65;
  localparam int unsigned EULER5_NODES = 161;
  localparam int unsigned TWO_GROUP_ENTRIES = 129;
  localparam int unsigned EULER_VEC_W = 5;

  // Channel datapath
  localparam int unsigned TAG_W = 7;
  localparam int unsigned GEN_W = 4;
  localparam int unsigned PORT_TAG_W = TAG_W + GEN_W;
  localparam int unsigned OUTSTANDING = 128;
  localparam int unsigned OUTSTANDING_W = 8;
  localparam int unsigned OP_FIFO_DEPTH = 16;
  localparam int unsigned OP_FIFO_W = 5;
  localparam int unsigned LAT_W = 6;
  localparam int unsigned TIMEOUT_W = 12;
  localparam int unsigned REREAD_W = 4;
  localparam int unsigned T_SHORT_W = 6;
  localparam int unsigned T_RFC_W = 10;
  localparam int unsigned T_REFI_W = 32;
  localparam int unsigned HANG_W = 20;
  localparam int unsigned CNT_W = 64;

  // Fail logging and analysis
  localparam int unsigned FAIL_FIFO_DEPTH = 64;
  localparam int unsigned ROW_BINS = 256;
  localparam int unsigned ROW_BIN_W = 8;
  localparam int unsigned ROW_SHIFT_W = 4;
  localparam int unsigned SPARE_ROWS = 8;
  localparam int unsigned SPARE_COLS = 4;
  localparam int unsigned SPARES = SPARE_ROWS + SPARE_COLS;
  localparam int unsigned SPARE_ROW_CNT_W = 4;
  localparam int unsigned SPARE_COL_CNT_W = 3;
  localparam int unsigned SPARSE_ENTRIES = 64;
  localparam int unsigned ANA_FIFO_DEPTH = 128;
  localparam int unsigned ANA_LEVEL_W = 8;

  // Repair records
  localparam int unsigned REP_REC_W = 19;
  localparam int unsigned REP_CHAIN_LEN = BANKS * SPARES * REP_REC_W;
  localparam int unsigned FUSE_AW = CH_W + BANK_W + 4;
  localparam int unsigned FUSE_DW = 32;
  localparam int unsigned FUSE_TIMEOUT_W = 16;

  // Register access
  localparam int unsigned REG_AW = 16;
  localparam int unsigned REG_DW = 32;
  localparam logic [31:0] IDCODE_DEFAULT = 32'h0A91_C0DF;

  // ---------------------------------------------------------------------------
  // Microinstruction format
  // ---------------------------------------------------------------------------

  typedef enum logic [3:0] {
    OPC_ILLEGAL  = 4'd0,
    OPC_ELEM     = 4'd1,
    OPC_EXT      = 4'd2,
    OPC_LOOP     = 4'd3,
    OPC_LOOP_END = 4'd4,
    OPC_PAT      = 4'd5,
    OPC_BRANCH   = 4'd6,
    OPC_PAUSE    = 4'd7,
    OPC_END      = 4'd8
  } opcode_e;

  typedef enum logic [1:0] {
    SRC_ZERO    = 2'd0,
    SRC_ONE     = 2'd1,
    SRC_CLASS   = 2'd2,
    SRC_CLASS_N = 2'd3
  } dsrc_e;

  typedef enum logic [1:0] {
    TGT_CURRENT   = 2'd0,
    TGT_DUMMY     = 2'd1,
    TGT_CONJUGATE = 2'd2,
    TGT_ADJOINING = 2'd3
  } target_e;

  typedef enum logic [1:0] {
    GUARD_NONE    = 2'd0,
    GUARD_WL_FIRST = 2'd1,
    GUARD_WL_LAST = 2'd2,
    GUARD_EDGE    = 2'd3
  } guard_e;

  // One operation of an element
  typedef struct packed {
    logic                write;
    dsrc_e               src;
    target_e             target;
    logic [REPEAT_W-1:0] repeat_m1;
    logic                link;
    guard_e              guard;
  } uop_t;

  localparam int unsigned UOP_W = $bits(uop_t);

  typedef enum logic [1:0] {
    ORDER_ROW    = 2'd0,
    ORDER_COL    = 2'd1,
    ORDER_ZIGZAG = 2'd2
  } order_e;

  typedef enum logic [3:0] {
    SEL_ALL           = 4'd0,
    SEL_CLASS         = 4'd1,
    SEL_CLASS_CHANGED = 4'd2,
    SEL_GROUP         = 4'd3,
    SEL_WL_TC         = 4'd4,
    SEL_WL_NON_TC     = 4'd5,
    SEL_HALF_UPPER    = 4'd6,
    SEL_HALF_LOWER    = 4'd7,
    SEL_ONE_PER_WL    = 4'd8,
    SEL_WL_FIRST_TC   = 4'd9,
    SEL_WL_LAST_TC    = 4'd10,
    SEL_CHANGED_BASES = 4'd11
  } sel_e;

  typedef enum logic [3:0] {
    CFN_NONE       = 4'd0,
    CFN_TILE5      = 4'd1,
    CFN_TWO_GROUP  = 4'd2,
    CFN_DELTA      = 4'd3,
    CFN_NLTF       = 4'd4,
    CFN_CHECKER    = 4'd5,
    CFN_ROW_STRIPE = 4'd6,
    CFN_COL_STRIPE = 4'd7,
    CFN_RES_OPEN   = 4'd8
  } class_fn_e;

  typedef struct packed {
    opcode_e                 opcode;
    logic [1:0]              ext_words;
    logic [OP_IDX_W-1:0]     ops_m1;
    order_e                  order;
    logic                    down;
    sel_e                    sel;
    logic [3:0]              sel_arg;
    class_fn_e               class_fn;
    logic [BANK_FIELD_W-1:0] bank_lo;
    logic [BANK_FIELD_W-1:0] bank_hi;
    logic [ROW_W-1:0]        row_lo;
    logic [ROW_W-1:0]        row_hi;
    logic [COL_W-1:0]        col_lo;
    logic [COL_W-1:0]        col_hi;
    logic                    reserved;
    uop_t [OPS_PER_WORD-1:0] ops;
  } insn_elem_t;

  typedef struct packed {
    opcode_e                 opcode;
    logic [75:0]             reserved;
    uop_t [OPS_PER_WORD-1:0] ops;
  } insn_ext_t;

  typedef struct packed {
    opcode_e               opcode;
    logic [98:0]           reserved;
    logic [LOOP_CNT_W-1:0] count;
  } insn_loop_t;

  typedef enum logic [2:0] {
    PAT_SET_INDEX    = 3'd0,
    PAT_STEP         = 3'd1,
    PAT_LOAD_ROM     = 3'd2,
    PAT_STEP_LOAD    = 3'd3,
    PAT_SET_CLASS    = 3'd4,
    PAT_CLEAR_CLASS  = 3'd5,
    PAT_TOGGLE_CLASS = 3'd6,
    PAT_SET_VECTOR   = 3'd7
  } pat_op_e;

  typedef struct packed {
    opcode_e              opcode;
    pat_op_e              op;
    logic                 rom5;
    logic [CLASS_W-1:0]   class_idx;
    logic [PAT_IDX_W-1:0] index;
    logic [CLASSES-1:0]   vector;
    logic                 rom2g;
    logic                 half;
    logic [89:0]          reserved;
  } insn_pat_t;

  typedef enum logic [3:0] {
    COND_ALWAYS     = 4'd0,
    COND_CLASS_EQ   = 4'd1,
    COND_CLASS_NE   = 4'd2,
    COND_CHANGED_IS = 4'd3,
    COND_INERT      = 4'd4,
    COND_LOOP_ODD   = 4'd5,
    COND_LOOP_LAST  = 4'd6,
    COND_AGEN_EVENT = 4'd7
  } cond_e;

  typedef struct packed {
    opcode_e                 opcode;
    cond_e                   cond;
    logic                    negate;
    logic [LOOP_LEVEL_W-1:0] level;
    logic [PC_W-1:0]         target;
    logic [15:0]             arg;
    logic [91:0]             reserved;
  } insn_branch_t;

  typedef struct packed {
    opcode_e            opcode;
    logic [90:0]        reserved;
    logic [PAUSE_W-1:0] cycles;
  } insn_pause_t;

  // Checker results
  typedef enum logic [4:0] {
    CHK_OK              = 5'd0,
    CHK_ILLEGAL_OPCODE  = 5'd1,
    CHK_LOOP_UNBALANCED = 5'd2,
    CHK_LOOP_DEPTH      = 5'd3,
    CHK_COUNT_RANGE     = 5'd4,
    CHK_BOUND_OVERFLOW  = 5'd5,
    CHK_ADDR_RANGE      = 5'd6,
    CHK_GEOMETRY        = 5'd7,
    CHK_SCRAMBLE        = 5'd8,
    CHK_BRANCH_TARGET   = 5'd9,
    CHK_PAIR_LINK       = 5'd10,
    CHK_NO_END          = 5'd11,
    CHK_ELEM_FORMAT     = 5'd12,
    CHK_PATTERN         = 5'd13,
    CHK_EMPTY_SWEEP     = 5'd14,
    CHK_REFRESH         = 5'd15,
    CHK_REGION          = 5'd16
  } chk_err_e;

  // ---------------------------------------------------------------------------
  // Configuration seen by the engine (locked while busy)
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [T_SHORT_W-1:0] t_rcd;
    logic [T_SHORT_W-1:0] t_rp;
    logic [T_SHORT_W-1:0] t_ras;
    logic [T_SHORT_W-1:0] t_wr;
    logic [T_RFC_W-1:0]   t_rfc;
    logic [T_REFI_W-1:0]  t_refi;
  } timing_t;

  typedef struct packed {
    logic [ROW_W-1:0] row_mask;
    logic [COL_W-1:0] col_mask;
    logic [TC_BIT_W-1:0] bit_mask;
    logic             invert;
  } tc_map_t;

  typedef struct packed {
    logic [ROW_W-1:0][ROW_PERM_W-1:0] row_perm;
    logic [ROW_W-1:0]                 row_xor;
    logic [COL_W-1:0][COL_PERM_W-1:0] col_perm;
    logic [COL_W-1:0]                 col_xor;
  } scramble_t;

  typedef struct packed {
    logic [CHANNELS-1:0]       chan_enable;
    logic                      lockstep;
    logic                      ecc_on;
    logic                      folded;
    logic [ROW_BITS_W-1:0]     row_bits;
    logic [COL_BITS_W-1:0]     col_bits;
    logic [BANK_W-1:0]         banks_m1;
    scramble_t                 scramble;
    tc_map_t                   tc;
    timing_t                   timing;
    logic [LAT_W-1:0]          rd_latency;
    logic [TIMEOUT_W-1:0]      rd_timeout;
    logic [REREAD_W-1:0]       reread;
    logic [HANG_W-1:0]         hang_limit;
    logic [ROW_SHIFT_W-1:0]    row_bin_shift;
    logic [FUSE_TIMEOUT_W-1:0] fuse_timeout;
  } cfg_t;

  // ---------------------------------------------------------------------------
  // Channel operation path
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic wl_first;
    logic wl_last;
    logic array_edge;
    logic sweep_last;
    logic upper_half;
  } addr_evt_t;

  localparam int unsigned AGEN_EVENTS = $bits(addr_evt_t);

  // Element sweep as loaded by the sequencer
  typedef struct packed {
    order_e             order;
    logic               down;
    sel_e               sel;
    logic [3:0]         sel_arg;
    logic [CLASS_W-1:0] changed_class;
    class_fn_e          class_fn;
    logic [BANK_W-1:0]  bank_lo;
    logic [BANK_W-1:0]  bank_hi;
    logic [ROW_W-1:0]   row_lo;
    logic [ROW_W-1:0]   row_hi;
    logic [COL_W-1:0]   col_lo;
    logic [COL_W-1:0]   col_hi;
  } sweep_t;

  // One word of a sweep from the address generator
  typedef struct packed {
    logic [BANK_W-1:0]  bank;
    logic [ROW_W-1:0]   row;
    logic [COL_W-1:0]   col;
    logic [ROW_W-1:0]   prow;
    logic [COL_W-1:0]   pcol;
    logic [ROW_W-1:0]   dummy_row;
    logic [ROW_W-1:0]   dummy_prow;
    logic [ROW_W-1:0]   conj_row;
    logic [ROW_W-1:0]   conj_prow;
    logic [ROW_W-1:0]   adj_row;
    logic [ROW_W-1:0]   adj_prow;
    logic [CLASS_W-1:0] cell_class;
    logic               empty;
    addr_evt_t          events;
  } addr_tok_t;

  typedef enum logic [1:0] {
    OPK_READ  = 2'd0,
    OPK_WRITE = 2'd1,
    OPK_PAUSE = 2'd2,
    OPK_END   = 2'd3
  } op_kind_e;

  // Sequencer to data generator
  typedef struct packed {
    op_kind_e               kind;
    logic [BANK_W-1:0]      bank;
    logic [ROW_W-1:0]       row;
    logic [COL_W-1:0]       col;
    logic [ROW_W-1:0]       prow;
    logic [COL_W-1:0]       pcol;
    logic                   value;
    logic                   compare;
    logic                   reread_ok;
    logic                   pair_first;
    logic [PAT_IDX_W-1:0]   pattern;
    logic [PC_W-1:0]        pc;
    logic [PAUSE_CNT_W-1:0] pause_m1;
  } gen_op_t;

  // Data generator to operation FIFO and scheduler
  typedef struct packed {
    op_kind_e             kind;
    logic [BANK_W-1:0]    bank;
    logic [ROW_W-1:0]     row;
    logic [COL_W-1:0]     col;
    logic [CW_W-1:0]      data;
    logic                 compare;
    logic                 reread_ok;
    logic                 pair_first;
    logic [PAT_IDX_W-1:0] pattern;
    logic [PC_W-1:0]      pc;
  } chan_op_t;

  // Array port commands
  typedef enum logic [1:0] {
    ROW_ACT  = 2'd0,
    ROW_PRE  = 2'd1,
    ROW_PREA = 2'd2,
    ROW_REF  = 2'd3
  } row_cmd_e;

  typedef enum logic {
    COL_RD = 1'b0,
    COL_WR = 1'b1
  } col_cmd_e;

  // Read issued by the scheduler, pushed into the comparator at the column handshake
  typedef struct packed {
    logic [TAG_W-1:0]     tag;
    logic [BANK_W-1:0]    bank;
    logic [ROW_W-1:0]     row;
    logic [COL_W-1:0]     col;
    logic [CW_W-1:0]      expected;
    logic                 compare;
    logic                 reread_ok;
    logic                 reread;
    logic [PAT_IDX_W-1:0] pattern;
    logic [PC_W-1:0]      pc;
  } rd_issue_t;

  // Re-read request from the comparator to the scheduler
  typedef struct packed {
    logic [BANK_W-1:0]    bank;
    logic [ROW_W-1:0]     row;
    logic [COL_W-1:0]     col;
    logic [CW_W-1:0]      expected;
    logic [PAT_IDX_W-1:0] pattern;
    logic [PC_W-1:0]      pc;
  } reread_req_t;

  // Word address, used for the classing release
  typedef struct packed {
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  row;
    logic [COL_W-1:0]  col;
  } word_addr_t;

  typedef enum logic [1:0] {
    CLS_NONE         = 2'd0,
    CLS_STABLE       = 2'd1,
    CLS_INTERMITTENT = 2'd2,
    CLS_UNCLASSED    = 2'd3
  } fail_class_e;

  typedef struct packed {
    logic [BANK_W-1:0]    bank;
    logic [ROW_W-1:0]     row;
    logic [COL_W-1:0]     col;
    logic [CW_W-1:0]      mask;
    logic [POP_W-1:0]     popcount;
    logic [PAT_IDX_W-1:0] pattern;
    logic [PC_W-1:0]      pc;
    fail_class_e          fclass;
    logic                 parity_err;
  } fail_rec_t;

  // Per-cycle event pulses from the comparator and scheduler to the logger
  typedef struct packed {
    logic parity_err;
    logic late;
    logic spurious;
    logic broken_pair;
    logic reread;
    logic intermittent;
  } chan_evt_t;

  // Severity of a read return with ECC on
  typedef enum logic [1:0] {
    SEV_NONE          = 2'd0,
    SEV_CORRECTED     = 2'd1,
    SEV_UNCORRECTABLE = 2'd2,
    SEV_RESERVED      = 2'd3
  } sev_e;

  // Syndrome event from the comparator to the logger
  typedef struct packed {
    logic [BANK_W-1:0]    bank;
    logic [ROW_W-1:0]     row;
    logic [COL_W-1:0]     col;
    sev_e                 severity;
    logic [ECC_K-1:0]     syndrome;
    logic                 parity_err;
    logic [PAT_IDX_W-1:0] pattern;
    logic [PC_W-1:0]      pc;
  } syn_evt_t;

  typedef enum logic [2:0] {
    CH_IDLE     = 3'd0,
    CH_RUNNING  = 3'd1,
    CH_DONE     = 3'd2,
    CH_ABORTED  = 3'd3,
    CH_ERROR    = 3'd4,
    CH_HUNG     = 3'd5,
    CH_DISABLED = 3'd6
  } ch_state_e;

  typedef enum logic [2:0] {
    CERR_NONE         = 3'd0,
    CERR_BOUND        = 3'd1,
    CERR_READ_TIMEOUT = 3'd2,
    CERR_TAG          = 3'd3,
    CERR_HANG         = 3'd4
  } ch_err_e;

  // ---------------------------------------------------------------------------
  // Redundancy analysis and repair
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    VERDICT_NOT_ANALYZED = 2'd0,
    VERDICT_ANALYZING    = 2'd1,
    VERDICT_REPAIRABLE   = 2'd2,
    VERDICT_UNREPAIRABLE = 2'd3
  } verdict_e;

  typedef struct packed {
    logic     complete;
    verdict_e verdict;
  } bank_verdict_t;

  // New spares chosen for one bank by the analyzer
  typedef struct packed {
    logic [SPARE_ROW_CNT_W-1:0]       rows;
    logic [SPARE_ROWS-1:0][ROW_W-1:0] row_addr;
    logic [SPARE_COL_CNT_W-1:0]       cols;
    logic [SPARE_COLS-1:0][COL_W-1:0] col_addr;
  } bank_alloc_t;

  // Spares a bank already has in use, from the repair register
  typedef struct packed {
    logic [SPARE_ROW_CNT_W-1:0] rows;
    logic [SPARE_COL_CNT_W-1:0] cols;
  } bank_used_t;

  // One soft-repair or fuse record
  typedef struct packed {
    logic             valid;
    logic             retired;
    logic [ROW_W-1:0] addr;
  } rep_rec_t;

  typedef enum logic [3:0] {
    REP_OK             = 4'd0,
    REP_BUSY           = 4'd1,
    REP_NOT_COMPLETE   = 4'd2,
    REP_UNREPAIRABLE   = 4'd3,
    REP_NO_SPARE       = 4'd4,
    REP_CHAIN_MISMATCH = 4'd5,
    REP_FUSE_MISMATCH  = 4'd6,
    REP_FUSE_TIMEOUT   = 4'd7
  } rep_err_e;

  // ---------------------------------------------------------------------------
  // Internal register bus (aq_regs to the channel, analyzer and repair windows)
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic              valid;
    logic              write;
    logic [7:0]        addr;
    logic [REG_DW-1:0] wdata;
  } rbus_req_t;

  typedef struct packed {
    logic              ready;
    logic              err;
    logic [REG_DW-1:0] rdata;
  } rbus_rsp_t;

  // Register map (byte addresses)
  localparam logic [REG_AW-1:0] REG_ID = 16'h0000;
  localparam logic [REG_AW-1:0] REG_CTRL = 16'h0004;
  localparam logic [REG_AW-1:0] REG_STATUS = 16'h0008;
  localparam logic [REG_AW-1:0] REG_ERROR = 16'h000C;
  localparam logic [REG_AW-1:0] REG_IRQ_ENABLE = 16'h0010;
  localparam logic [REG_AW-1:0] REG_IRQ_STATUS = 16'h0014;
  localparam logic [REG_AW-1:0] REG_CHAN_ENDED = 16'h0018;
  localparam logic [REG_AW-1:0] REG_CHAN_ABORT = 16'h001C;
  localparam logic [REG_AW-1:0] REG_PROG_ADDR = 16'h0020;
  localparam logic [REG_AW-1:0] REG_PROG_WDATA0 = 16'h0024;
  localparam logic [REG_AW-1:0] REG_PROG_WDATA3 = 16'h0030;
  localparam logic [REG_AW-1:0] REG_PROG_RDATA0 = 16'h0034;
  localparam logic [REG_AW-1:0] REG_PROG_RDATA3 = 16'h0040;
  localparam logic [REG_AW-1:0] REG_BOUND_LO = 16'h0044;
  localparam logic [REG_AW-1:0] REG_BOUND_HI = 16'h0048;
  localparam logic [REG_AW-1:0] REG_GFAIL_LO = 16'h004C;
  localparam logic [REG_AW-1:0] REG_GFAIL_HI = 16'h0050;
  localparam logic [REG_AW-1:0] REG_VERSION = 16'h0054;
  localparam logic [REG_AW-1:0] REG_MODE = 16'h0080;
  localparam logic [REG_AW-1:0] REG_CHAN_ENABLE = 16'h0084;
  localparam logic [REG_AW-1:0] REG_GEOMETRY = 16'h0088;
  localparam logic [REG_AW-1:0] REG_ROW_PERM0 = 16'h008C;
  localparam logic [REG_AW-1:0] REG_ROW_PERM1 = 16'h0090;
  localparam logic [REG_AW-1:0] REG_ROW_PERM2 = 16'h0094;
  localparam logic [REG_AW-1:0] REG_ROW_XOR = 16'h0098;
  localparam logic [REG_AW-1:0] REG_COL_SCRAMBLE = 16'h009C;
  localparam logic [REG_AW-1:0] REG_TC_ROW = 16'h00A0;
  localparam logic [REG_AW-1:0] REG_TC_COL = 16'h00A4;
  localparam logic [REG_AW-1:0] REG_TIMING0 = 16'h00A8;
  localparam logic [REG_AW-1:0] REG_TIMING1 = 16'h00AC;
  localparam logic [REG_AW-1:0] REG_REFRESH = 16'h00B0;
  localparam logic [REG_AW-1:0] REG_READ = 16'h00B4;
  localparam logic [REG_AW-1:0] REG_HANG = 16'h00B8;
  localparam logic [REG_AW-1:0] REG_FUSE_TIMEOUT = 16'h00BC;
  localparam logic [REG_AW-1:0] REG_REPAIR_BASE = 16'h0100;
  localparam logic [REG_AW-1:0] REG_CHAN_BASE = 16'h1000;
  localparam logic [REG_AW-1:0] REG_ANA_BASE = 16'h2000;
  localparam int unsigned CHAN_WINDOW = 32'h0000_0100;

  // Channel window offsets
  localparam logic [7:0] CH_STATUS = 8'h00;
  localparam logic [7:0] CH_STEPS_LO = 8'h08;
  localparam logic [7:0] CH_STEPS_HI = 8'h0C;
  localparam logic [7:0] CH_FAIL_WORDS_LO = 8'h10;
  localparam logic [7:0] CH_FAIL_WORDS_HI = 8'h14;
  localparam logic [7:0] CH_FAIL_BITS_LO = 8'h18;
  localparam logic [7:0] CH_FAIL_BITS_HI = 8'h1C;
  localparam logic [7:0] CH_PARITY_LO = 8'h20;
  localparam logic [7:0] CH_PARITY_HI = 8'h24;
  localparam logic [7:0] CH_LATE_LO = 8'h28;
  localparam logic [7:0] CH_LATE_HI = 8'h2C;
  localparam logic [7:0] CH_SPURIOUS_LO = 8'h30;
  localparam logic [7:0] CH_SPURIOUS_HI = 8'h34;
  localparam logic [7:0] CH_BROKEN_LO = 8'h38;
  localparam logic [7:0] CH_BROKEN_HI = 8'h3C;
  localparam logic [7:0] CH_DROPPED_LO = 8'h40;
  localparam logic [7:0] CH_DROPPED_HI = 8'h44;
  localparam logic [7:0] CH_INTERMIT_LO = 8'h48;
  localparam logic [7:0] CH_INTERMIT_HI = 8'h4C;
  localparam logic [7:0] CH_REREADS_LO = 8'h50;
  localparam logic [7:0] CH_REREADS_HI = 8'h54;
  localparam logic [7:0] CH_FIFO_STATUS = 8'h60;
  localparam logic [7:0] CH_FIFO_POP = 8'h64;
  localparam logic [7:0] CH_HEAD0 = 8'h68;
  localparam logic [7:0] CH_HEAD1 = 8'h6C;
  localparam logic [7:0] CH_HEAD2 = 8'h70;
  localparam logic [7:0] CH_HEAD3 = 8'h74;
  localparam logic [7:0] CH_HIST_ADDR = 8'h78;
  localparam logic [7:0] CH_HIST_DATA = 8'h7C;

  // Even parity of each byte
  function automatic logic [PAR_W-1:0] byte_parity(input logic [DATA_W-1:0] data);
    logic [PAR_W-1:0] par;
    for (int b = 0; b < PAR_W; b++) begin
      par[b] = ^data[b*8+:8];
    end
    return par;
  endfunction

  // Reads discarded by a comparator error
  localparam int unsigned DISCARD_W = OUTSTANDING_W + 1;
  localparam logic [7:0] CH_DISCARDED = 8'h84;

  // Syndrome logging and the check bits of the fail record
  localparam logic [7:0] CH_CORRECTED_LO = 8'h88;
  localparam logic [7:0] CH_CORRECTED_HI = 8'h8C;
  localparam logic [7:0] CH_UNCORR_LO = 8'h90;
  localparam logic [7:0] CH_UNCORR_HI = 8'h94;
  localparam logic [7:0] CH_SYN_DROPPED_LO = 8'h98;
  localparam logic [7:0] CH_SYN_DROPPED_HI = 8'h9C;
  localparam logic [7:0] CH_SYN_STATUS = 8'hA0;
  localparam logic [7:0] CH_SYN_POP = 8'hA4;
  localparam logic [7:0] CH_SYN_HEAD0 = 8'hA8;
  localparam logic [7:0] CH_SYN_HEAD1 = 8'hAC;
  localparam logic [7:0] CH_HEAD4 = 8'hB0;

  // Even parity of the check field and severity of a return
  function automatic logic check_parity(input logic [ECC_K-1:0] check, input sev_e severity);
    return ^{check, severity};
  endfunction

endpackage
