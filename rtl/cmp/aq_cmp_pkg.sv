// Comparator types

package aq_cmp_pkg;
  import aq_pkg::*;

  localparam int unsigned TIME_W = TIMEOUT_W + 1;
  localparam int unsigned CREDIT_W = OUTSTANDING_W + 2;

  // Accepted read in the compare stage
  typedef struct packed {
    word_addr_t           addr;
    logic [CW_W-1:0]      expected;
    logic                 compare;
    logic                 reread_ok;
    logic                 reread;
    logic [PAT_IDX_W-1:0] pattern;
    logic [PC_W-1:0]      pc;
  } cmp_stage_t;

endpackage
