// Fuse sequencer

module aq_repair_fuse
  import aq_pkg::*;
#(
    parameter int unsigned LINE_AW = CH_W + BANK_W
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          i_start,
    input  logic                          i_loading,
    input  logic     [FUSE_TIMEOUT_W-1:0] i_timeout,
    output logic                          o_done,
    input  rep_rec_t [        SPARES-1:0] i_line,
    input  logic     [        SPARES-1:0] i_pend,
    output logic                          o_ram_en,
    output logic                          o_ram_we,
    output logic     [       LINE_AW-1:0] o_line_addr,
    output logic     [               3:0] o_spare,
    output logic                          o_fetch,
    output logic                          o_store,
    output logic                          o_loaded,
    output rep_rec_t                      o_record,
    output logic                          o_damaged,
    output logic                          o_programmed,
    output logic                          o_mismatch,
    output logic                          o_timeout,
    output logic                          o_fuse_req,
    input  logic                          i_fuse_ack,
    output logic                          o_fuse_write,
    output logic     [       FUSE_AW-1:0] o_fuse_addr,
    output logic     [       FUSE_DW-1:0] o_fuse_wdata,
    input  logic     [       FUSE_DW-1:0] i_fuse_rdata
);

  localparam int unsigned SPARE_W = 4;
  localparam logic [FUSE_TIMEOUT_W-1:0] FUSE_LOAD_TIMEOUT = 16'd1024;

  typedef enum logic [3:0] {
    FS_IDLE      = 4'd0,
    FS_LINE      = 4'd1,
    FS_LINE_DATA = 4'd2,
    FS_RECORD    = 4'd3,
    FS_WRITE     = 4'd4,
    FS_WAIT_LOW  = 4'd5,
    FS_WAIT_ACK  = 4'd6,
    FS_QUIET     = 4'd7,
    FS_STORE     = 4'd8
  } fuse_state_e;

  fuse_state_e state_r;
  logic pass_r;
  logic [CH_W-1:0] ch_r;
  logic [BANK_W-1:0] bank_r;
  logic [SPARE_W-1:0] spare_r;
  logic [SPARES-1:0] word_done_r;
  logic line_wrote_r;
  logic word_todo;
  logic last_spare;
  logic last_line;
  logic record_done;
  logic ack_taken;
  logic fuse_req_r;
  logic fuse_write_r;
  logic [FUSE_AW-1:0] fuse_addr_r;
  logic [FUSE_DW-1:0] fuse_wdata_r;
  logic [FUSE_TIMEOUT_W-1:0] wait_r;
  logic [FUSE_TIMEOUT_W-1:0] quiet_r;
  logic fuse_ack_r;
  logic [FUSE_DW-1:0] fuse_rdata_r;
  logic [FUSE_TIMEOUT_W-1:0] timeout_r;
  logic wait_expired;
  logic load_expired;
  logic quiet_expired;
  logic hs_timeout;
  logic fuse_loadable;
  rep_rec_t fuse_record;
  logic fuse_damaged;

  // Register the macro inputs
  // Keep every gate off the fuse input ports. They arrive late in the period and carry the hold
  // buffers of the layout, so the handshake and its timeouts act on these flops a cycle later.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fuse_ack_r   <= 1'b0;
      fuse_rdata_r <= '0;
    end else begin
      fuse_ack_r   <= i_fuse_ack;
      fuse_rdata_r <= i_fuse_rdata;
    end
  end

  // Register the timeout limit
  // Start the timeout compare at a flop instead of the configuration port, whose input budget
  // leaves little of the period. The load ignores the limit, and no command starts in the
  // cycle after reset, so the cleared flop is never used.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timeout_r <= '0;
    end else begin
      timeout_r <= i_timeout;
    end
  end

  // Take a word as a record only if nothing outside the record is blown. A word with any
  // other bit pattern would miscompare on every later read-back, so it holds its spare instead.
  assign fuse_loadable = fuse_rdata_r[REP_REC_W-1] && (fuse_rdata_r[FUSE_DW-1:REP_REC_W] == '0);
  assign fuse_record = fuse_loadable ? rep_rec_t'(fuse_rdata_r[REP_REC_W-1:0]) : '0;
  assign fuse_damaged = !fuse_loadable && (fuse_rdata_r != '0);

  // Pick the fuse words of the pass: new records when writing, every record when reading back
  assign word_todo = i_line[spare_r].valid && !word_done_r[spare_r] && (pass_r || i_pend[spare_r]);

  assign last_spare = (spare_r == SPARE_W'(SPARES - 1));
  assign last_line = (bank_r == BANK_W'(BANKS - 1)) && (ch_r == CH_W'(CHANNELS - 1));
  assign record_done = (state_r == FS_RECORD) && !word_todo && last_spare && !line_wrote_r &&
      last_line && pass_r;
  assign ack_taken = (state_r == FS_WAIT_ACK) && fuse_ack_r;

  // Expire one count later than the limit. The first registered value after the request changes
  // is the level from before the change, so the macro still gets the full limit at the port.
  assign wait_expired = (timeout_r != '0) && (wait_r >= timeout_r);

  // The load runs before software can set FUSE_TIMEOUT, so it keeps the reset value
  assign load_expired = (wait_r >= FUSE_LOAD_TIMEOUT);
  assign quiet_expired = ((wait_r + 1'b1) >= FUSE_LOAD_TIMEOUT);

  // Time out a fuse wait, with the load's limit while loading
  always_comb begin
    unique case (state_r)
      FS_QUIET: hs_timeout = fuse_ack_r && quiet_expired;
      FS_WAIT_LOW: hs_timeout = fuse_ack_r && (i_loading ? load_expired : wait_expired);
      FS_WAIT_ACK: hs_timeout = !fuse_ack_r && (i_loading ? load_expired : wait_expired);
      default: hs_timeout = 1'b0;
    endcase
  end

  // Step through the lines, the records and the handshake
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r <= FS_QUIET;
      pass_r  <= 1'b0;
      ch_r    <= '0;
      bank_r  <= '0;
      spare_r <= '0;
    end else begin
      unique case (state_r)
        FS_IDLE: begin
          if (i_start) begin
            pass_r  <= 1'b0;
            bank_r  <= '0;
            ch_r    <= '0;
            state_r <= FS_LINE;
          end
        end

        FS_LINE: state_r <= FS_LINE_DATA;

        FS_LINE_DATA: begin
          spare_r <= '0;
          state_r <= FS_RECORD;
        end

        FS_RECORD: begin
          if (word_todo) begin
            state_r <= FS_WAIT_LOW;
          end else if (!last_spare) begin
            spare_r <= spare_r + 1'b1;
          end else if (line_wrote_r) begin
            state_r <= FS_WRITE;
          end else begin
            state_r <= FS_LINE;
            if (bank_r != BANK_W'(BANKS - 1)) begin
              bank_r <= bank_r + 1'b1;
            end else if (ch_r != CH_W'(CHANNELS - 1)) begin
              bank_r <= '0;
              ch_r   <= ch_r + 1'b1;
            end else if (!pass_r) begin
              pass_r <= 1'b1;
              bank_r <= '0;
              ch_r   <= '0;
            end else begin
              state_r <= FS_IDLE;
            end
          end
        end

        // Store the line with its new records marked as programmed
        FS_WRITE: state_r <= FS_RECORD;

        FS_WAIT_LOW: begin
          if (!fuse_ack_r) begin
            state_r <= FS_WAIT_ACK;
          end
        end

        FS_WAIT_ACK: begin
          if (fuse_ack_r) begin
            if (!i_loading) begin
              state_r <= FS_RECORD;
            end else if (!last_spare) begin
              spare_r <= spare_r + 1'b1;
              state_r <= FS_WAIT_LOW;
            end else begin
              state_r <= FS_STORE;
            end
          end
        end

        // Wait until an access cut off by the reset can no longer be answered
        FS_QUIET: begin
          if (!fuse_ack_r && ((quiet_r + 1'b1) >= FUSE_LOAD_TIMEOUT)) begin
            state_r <= FS_WAIT_LOW;
          end
        end

        // Keep the line read from the fuses and go on to the next
        FS_STORE: begin
          spare_r <= '0;
          state_r <= FS_WAIT_LOW;
          if (bank_r != BANK_W'(BANKS - 1)) begin
            bank_r <= bank_r + 1'b1;
          end else if (ch_r != CH_W'(CHANNELS - 1)) begin
            bank_r <= '0;
            ch_r   <= ch_r + 1'b1;
          end else begin
            state_r <= FS_IDLE;
          end
        end

        default: state_r <= FS_IDLE;
      endcase

      // Give up a timed-out wait, keeping what the load has read so far
      if (hs_timeout) begin
        state_r <= FS_IDLE;
      end
    end
  end

  // Track the words of the line
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_done_r  <= '0;
      line_wrote_r <= 1'b0;
    end else begin
      if (state_r == FS_LINE_DATA) begin
        word_done_r  <= '0;
        line_wrote_r <= 1'b0;
      end
      if (state_r == FS_WRITE) begin
        line_wrote_r <= 1'b0;
      end
      if (ack_taken && !i_loading) begin
        word_done_r[spare_r] <= 1'b1;
        if (fuse_write_r) begin
          line_wrote_r <= 1'b1;
        end
      end
    end
  end

  // Drive the fuse request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fuse_req_r   <= 1'b0;
      fuse_write_r <= 1'b0;
      fuse_addr_r  <= '0;
      fuse_wdata_r <= '0;
    end else begin
      if ((state_r == FS_RECORD) && word_todo) begin
        fuse_write_r <= !pass_r;
        fuse_addr_r  <= {ch_r, bank_r, spare_r};
        fuse_wdata_r <= FUSE_DW'(i_line[spare_r]);
      end
      if ((state_r == FS_WAIT_LOW) && !fuse_ack_r) begin
        fuse_req_r <= 1'b1;
      end
      if (ack_taken) begin
        fuse_req_r <= 1'b0;
        if (i_loading && !last_spare) begin
          fuse_addr_r <= {ch_r, bank_r, spare_r + 1'b1};
        end
      end
      if (state_r == FS_STORE) begin
        if (bank_r != BANK_W'(BANKS - 1)) begin
          fuse_addr_r <= {ch_r, bank_r + 1'b1, SPARE_W'(0)};
        end else if (ch_r != CH_W'(CHANNELS - 1)) begin
          fuse_addr_r <= {ch_r + 1'b1, BANK_W'(0), SPARE_W'(0)};
        end
      end
      if (hs_timeout) begin
        fuse_req_r <= 1'b0;
      end
    end
  end

  // Count the wait for the acknowledge, and the quiet time after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_r  <= '0;
      // Start at all ones, so that the cleared input register in the first cycle after reset
      // wraps the count to zero and is not taken for a quiet port
      quiet_r <= '1;
    end else begin
      unique case (state_r)
        FS_RECORD: begin
          if (word_todo) begin
            wait_r <= '0;
          end
        end
        FS_WAIT_LOW: wait_r <= fuse_ack_r ? wait_r + 1'b1 : '0;
        FS_WAIT_ACK: wait_r <= fuse_ack_r ? '0 : wait_r + 1'b1;
        // Count every acknowledge cycle toward the load timeout, in a row or
        // not, so that an acknowledge that keeps toggling cannot hold the load
        FS_QUIET: begin
          if (fuse_ack_r) begin
            quiet_r <= '0;
            wait_r  <= wait_r + 1'b1;
          end else begin
            quiet_r <= quiet_r + 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  // Finish after the last line or at a time-out
  assign o_done = hs_timeout || record_done || ((state_r == FS_STORE) && last_line);

  assign o_ram_en = (state_r == FS_LINE) || (state_r == FS_WRITE) || (state_r == FS_STORE);
  assign o_ram_we = (state_r == FS_WRITE) || (state_r == FS_STORE);
  assign o_line_addr = {ch_r, bank_r};
  assign o_spare = spare_r;
  assign o_fetch = (state_r == FS_LINE_DATA);
  assign o_store = (state_r == FS_STORE);
  assign o_loaded = ack_taken && i_loading;
  assign o_record = fuse_record;
  assign o_damaged = fuse_damaged;
  assign o_programmed = ack_taken && !i_loading && fuse_write_r;
  assign o_mismatch = ack_taken && !i_loading && !fuse_write_r && (fuse_rdata_r != fuse_wdata_r);
  assign o_timeout = hs_timeout;
  // Drop the request in the first reset cycle, as the array lanes do
  assign o_fuse_req = fuse_req_r && rst_n;
  assign o_fuse_write = fuse_write_r;
  assign o_fuse_addr = fuse_addr_r;
  assign o_fuse_wdata = fuse_wdata_r;

`ifndef SYNTHESIS
  a_fuse_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (fuse_req_r && $past(
      fuse_req_r
  )) |-> $stable(
      {fuse_write_r, fuse_addr_r, fuse_wdata_r}
  ));
  a_fuse_req_after_ack_low :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(fuse_req_r) |-> $past(!fuse_ack_r));
  // An acknowledge that rises at the port during a request is taken exactly once, in the next
  // cycle, unless the wait had already run out
  a_fuse_ack_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (fuse_req_r && i_fuse_ack && !fuse_ack_r && !hs_timeout) |=> ack_taken);
  a_fuse_ack_taken_once :
  assert property (@(posedge clk) disable iff (!rst_n) ack_taken |=> (!fuse_req_r && !ack_taken));
  a_fuse_ack_needs_req :
  assert property (@(posedge clk) disable iff (!rst_n) ack_taken |-> fuse_req_r);
  a_fuse_req_drops_on_ack_or_timeout :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      fuse_req_r
  ) |-> $past(
      ack_taken || hs_timeout
  ));
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) i_start |-> (state_r == FS_IDLE));
  a_loaded_word_blank_above :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fuse_record.valid |-> (fuse_rdata_r == FUSE_DW'(fuse_record)));
  a_loaded_or_damaged :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (fuse_rdata_r != '0) |-> (fuse_record.valid != fuse_damaged));
`endif

endmodule
