// Analyzer sparse-fault store

module aq_ra_store
  import aq_pkg::*;
#(
    parameter string MACRO = "fakeram_256x128",
    parameter int unsigned ENTRIES = SPARSE_ENTRIES,
    parameter int unsigned SLOT_W = $clog2(ENTRIES)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               i_start,
    input  logic [  ROW_W-1:0] i_key_row,
    input  logic [  COL_W-1:0] i_key_col,
    output logic [ENTRIES-1:0] o_row_eq,
    output logic [ENTRIES-1:0] o_col_eq,
    input  logic [ SLOT_W-1:0] i_pick_slot,
    output logic [  ROW_W-1:0] o_pick_row,
    output logic [  COL_W-1:0] o_pick_col,
    input  logic               i_free,
    input  logic [ENTRIES-1:0] i_free_mask,
    input  logic               i_insert,
    input  logic [  ROW_W-1:0] i_insert_row,
    input  logic [  COL_W-1:0] i_insert_col,
    input  logic               i_swap,
    input  logic [ BANK_W-1:0] i_swap_bank,
    input  logic               i_final,
    input  logic               i_load_valid,
    input  logic [ BANK_W-1:0] i_load_bank,
    output logic               o_load_done,
    output logic               o_busy,
    output logic               o_swap_done,
    output logic [ BANK_W-1:0] o_swap_bank,
    output logic               o_loaded,
    output logic [ BANK_W-1:0] o_bank,
    output logic [ENTRIES-1:0] o_valid,
    output logic               o_full
);

  localparam int unsigned LINE_WORDS = 4;
  localparam int unsigned WORD_ENTRIES = ENTRIES / LINE_WORDS;
  localparam int unsigned ENTRY_W = 1 + ROW_W + COL_W;
  localparam int unsigned WORD_W = WORD_ENTRIES * ENTRY_W;
  localparam int unsigned WORD_SEL_W = $clog2(LINE_WORDS);
  localparam int unsigned TOP_SLOT = ENTRIES - WORD_ENTRIES;

  typedef enum logic [1:0] {
    SW_IDLE  = 2'd0,
    SW_WRITE = 2'd1,
    SW_READ  = 2'd2,
    SW_LOAD  = 2'd3
  } swap_e;

  typedef struct packed {
    logic             valid;
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] col;
  } entry_t;

  // Match stage, holding the loaded bank
  logic [ENTRIES-1:0] valid_r;
  logic [ENTRIES-1:0][ROW_W-1:0] row_r;
  logic [ENTRIES-1:0][COL_W-1:0] col_r;
  logic [BANK_W-1:0] current_bank_r;
  logic loaded_r;
  logic dirty_r;
  logic [ENTRIES-1:0] free_slot;
  logic [ENTRIES-1:0] free_slot_r;
  logic full_r;
  logic [BANKS-1:0] line_ok_r;

  // Swap and RAM
  swap_e swap_r;
  logic [BANK_W-1:0] swap_bank_r;
  logic swap_final_r;
  logic swap_start;
  logic swap_done;
  logic [BANK_W-1:0] swap_bank;
  logic load_hit;
  logic ram_en;
  logic ram_we;
  logic [BANK_W+WORD_SEL_W-1:0] ram_addr;
  logic [WORD_W-1:0] ram_wdata;
  logic [WORD_W-1:0] ram_rdata;
  entry_t [WORD_ENTRIES-1:0] word_in;
  logic [WORD_SEL_W-1:0] word_r;
  logic swap_last;
  logic shift;
  logic load_done_r;

  // Compare one key with every entry
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      o_row_eq[i] = valid_r[i] && (row_r[i] == i_key_row);
      o_col_eq[i] = valid_r[i] && (col_r[i] == i_key_col);
    end
  end

  assign o_pick_row = row_r[i_pick_slot];
  assign o_pick_col = col_r[i_pick_slot];

  // Start a bank swap for a fail or for the allocator
  assign load_hit = loaded_r && (current_bank_r == i_load_bank);
  assign swap_start = (swap_r == SW_IDLE) && (i_swap || (i_load_valid && !load_hit));
  assign swap_bank = i_final ? i_load_bank : i_swap_bank;
  assign swap_last = (word_r == WORD_SEL_W'(LINE_WORDS - 1));
  assign swap_done = ((swap_r == SW_READ) && !line_ok_r[swap_bank_r]) ||
      ((swap_r == SW_LOAD) && swap_last);

  // Pack the lowest word of the line and unpack the arriving one
  always_comb begin
    for (int i = 0; i < WORD_ENTRIES; i++) begin
      ram_wdata[i*ENTRY_W+:ENTRY_W] = {valid_r[i], row_r[i], col_r[i]};
      word_in[i] = ram_rdata[i*ENTRY_W+:ENTRY_W];
    end
  end

  // Address one word of a bank line
  always_comb begin
    ram_en   = 1'b0;
    ram_we   = 1'b0;
    ram_addr = {swap_bank_r, word_r};
    if (swap_r == SW_WRITE) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = {current_bank_r, word_r};
    end else if ((swap_r == SW_READ) && line_ok_r[swap_bank_r]) begin
      ram_en   = 1'b1;
      ram_addr = {swap_bank_r, WORD_SEL_W'(0)};
    end else if ((swap_r == SW_LOAD) && !swap_last) begin
      ram_en   = 1'b1;
      ram_addr = {swap_bank_r, word_r + 1'b1};
    end
  end

  aq_ram_1rw #(
      .DEPTH(BANKS * LINE_WORDS),
      .WIDTH(WORD_W),
      .MACRO(MACRO)
  ) u_lines (
      .clk(clk),
      .i_en(ram_en),
      .i_we(ram_we),
      .i_addr(ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // Sequence the swap
  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      swap_r <= SW_IDLE;
      swap_final_r <= 1'b0;
      load_done_r <= 1'b0;
      word_r <= '0;
    end else begin
      load_done_r <= 1'b0;
      case (swap_r)
        SW_IDLE: begin
          word_r <= '0;
          if (swap_start) begin
            swap_r <= (loaded_r && dirty_r) ? SW_WRITE : SW_READ;
            swap_final_r <= i_final;
          end else if (i_load_valid) begin
            load_done_r <= 1'b1;
          end
        end
        SW_WRITE: begin
          word_r <= swap_last ? '0 : word_r + 1'b1;
          if (swap_last) begin
            swap_r <= SW_READ;
          end
        end
        SW_READ: begin
          if (line_ok_r[swap_bank_r]) begin
            swap_r <= SW_LOAD;
          end else begin
            swap_r <= SW_IDLE;
            load_done_r <= swap_final_r;
          end
        end
        default: begin
          word_r <= word_r + 1'b1;
          if (swap_last) begin
            swap_r <= SW_IDLE;
            load_done_r <= swap_final_r;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (swap_start) begin
      swap_bank_r <= swap_bank;
    end
  end

  // Note the banks whose line has been written since the start
  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      line_ok_r <= '0;
    end else if (swap_r == SW_WRITE) begin
      line_ok_r[current_bank_r] <= 1'b1;
    end
  end

  // Shift the line one word down for a write-back or a load
  // A write-back rotates the line through four words, which leaves it in place.
  assign shift = (swap_r == SW_WRITE) || (swap_r == SW_LOAD);

  // Update the match stage
  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      valid_r  <= '0;
      loaded_r <= 1'b0;
      dirty_r  <= 1'b0;
    end else if ((swap_r == SW_READ) && !line_ok_r[swap_bank_r]) begin
      valid_r  <= '0;
      loaded_r <= 1'b1;
      dirty_r  <= 1'b0;
    end else if (shift) begin
      for (int i = 0; i < TOP_SLOT; i++) begin
        valid_r[i] <= valid_r[i+WORD_ENTRIES];
      end
      for (int i = 0; i < WORD_ENTRIES; i++) begin
        valid_r[TOP_SLOT+i] <= (swap_r == SW_LOAD) ? word_in[i].valid : valid_r[i];
      end
      loaded_r <= (swap_r == SW_LOAD) || loaded_r;
      dirty_r  <= 1'b0;
    end else if (i_free) begin
      valid_r <= valid_r & ~i_free_mask;
      dirty_r <= 1'b1;
    end else if (i_insert) begin
      valid_r <= valid_r | free_slot_r;
      dirty_r <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (shift) begin
      for (int i = 0; i < TOP_SLOT; i++) begin
        row_r[i] <= row_r[i+WORD_ENTRIES];
        col_r[i] <= col_r[i+WORD_ENTRIES];
      end
      for (int i = 0; i < WORD_ENTRIES; i++) begin
        row_r[TOP_SLOT+i] <= (swap_r == SW_LOAD) ? word_in[i].row : row_r[i];
        col_r[TOP_SLOT+i] <= (swap_r == SW_LOAD) ? word_in[i].col : col_r[i];
      end
    end else if (i_insert) begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (free_slot_r[i]) begin
          row_r[i] <= i_insert_row;
          col_r[i] <= i_insert_col;
        end
      end
    end
  end

  // Find the first free entry a cycle ahead
  // Nothing changes valid_r in the cycle before an insert, because the front
  // end only advances a new fault while the match stage is quiet.
  always_comb begin
    logic below_full;
    below_full = 1'b1;
    for (int i = 0; i < ENTRIES; i++) begin
      free_slot[i] = !valid_r[i] && below_full;
      below_full   = below_full && valid_r[i];
    end
  end

  always_ff @(posedge clk) begin
    full_r <= &valid_r;
    free_slot_r <= free_slot;
  end

  always_ff @(posedge clk) begin
    if (swap_done) begin
      current_bank_r <= swap_bank_r;
    end
  end

  assign o_load_done = load_done_r;
  assign o_busy = (swap_r != SW_IDLE);
  assign o_swap_done = swap_done;
  assign o_swap_bank = swap_bank_r;
  assign o_loaded = loaded_r;
  assign o_bank = current_bank_r;
  assign o_valid = valid_r;
  assign o_full = full_r;

`ifndef SYNTHESIS
  a_free_slot_current :
  assert property (@(posedge clk) disable iff (!rst_n) i_insert |->
                   ((free_slot_r == (~valid_r & (valid_r + 1'b1))) && (full_r == &valid_r)));
  a_no_change_in_swap :
  assert property (@(posedge clk) disable iff (!rst_n) (i_free || i_insert) |-> !o_busy);
`endif

endmodule
