// Soft-repair chain shifter

module aq_repair_chain
  import aq_pkg::*;
#(
    parameter int unsigned LINES   = CHANNELS * BANKS,
    parameter int unsigned LINE_AW = CH_W + BANK_W
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    i_start,
    output logic                    o_done,
    output logic                    o_ram_en,
    output logic     [ LINE_AW-1:0] o_ram_addr,
    input  rep_rec_t [  SPARES-1:0] i_ram_line,
    input  logic     [   LINES-1:0] i_line_valid,
    output logic                    o_shift,
    output logic                    o_update,
    output logic     [CHANNELS-1:0] o_sdo,
    input  logic     [CHANNELS-1:0] i_sdi,
    output logic                    o_miscompare,
    output logic     [    CH_W-1:0] o_miscompare_ch,
    output logic     [  BANK_W-1:0] o_miscompare_bank,
    output logic     [         3:0] o_miscompare_spare
);

  localparam int unsigned SPARE_W = 4;
  localparam int unsigned BIT_CNT_W = 5;
  localparam int unsigned ISSUE_W = CH_W + 1;

  typedef enum logic [2:0] {
    CS_IDLE   = 3'd0,
    CS_LOAD   = 3'd1,
    CS_SHIFT  = 3'd2,
    CS_UPDATE = 3'd3,
    CS_DRAIN  = 3'd4
  } chain_state_e;

  chain_state_e state_r;
  logic pass_r;
  logic [BANK_W-1:0] bank_r;
  logic [SPARE_W-1:0] spare_r;
  logic [BIT_CNT_W-1:0] bit_r;
  logic [ISSUE_W-1:0] issue_r;
  logic issue;
  logic last_bit;
  logic capture_r;
  logic [CH_W-1:0] capture_ch_r;
  logic capture_line_valid_r;
  logic [CHANNELS-1:0][REP_REC_W-1:0] chain_buf_r;
  logic shift_r;
  logic update_r;
  logic [CHANNELS-1:0] sdo_r;
  logic [BANK_W-1:0] sdo_bank_r;
  logic [SPARE_W-1:0] sdo_spare_r;
  logic compare_r;
  logic [CHANNELS-1:0] miscompare_r;
  logic [BANK_W-1:0] compare_bank_r;
  logic [SPARE_W-1:0] compare_spare_r;
  logic [CH_W-1:0] first_miscompare;

  assign issue = (state_r == CS_LOAD) && (issue_r < ISSUE_W'(CHANNELS));
  assign last_bit = (bit_r == BIT_CNT_W'(REP_REC_W - 1));

  // Walk spares and banks from the far end of the chain
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r <= CS_IDLE;
      pass_r  <= 1'b0;
      bank_r  <= '0;
      spare_r <= '0;
      bit_r   <= '0;
      issue_r <= '0;
    end else begin
      unique case (state_r)
        CS_IDLE: begin
          if (i_start) begin
            pass_r  <= 1'b0;
            bank_r  <= BANK_W'(BANKS - 1);
            spare_r <= SPARE_W'(SPARES - 1);
            issue_r <= '0;
            state_r <= CS_LOAD;
          end
        end

        CS_LOAD: begin
          if (issue) begin
            issue_r <= issue_r + 1'b1;
          end
          if (capture_r && (capture_ch_r == CH_W'(CHANNELS - 1))) begin
            bit_r   <= '0;
            state_r <= CS_SHIFT;
          end
        end

        CS_SHIFT: begin
          if (!last_bit) begin
            bit_r <= bit_r + 1'b1;
          end else begin
            issue_r <= '0;
            if (spare_r != '0) begin
              spare_r <= spare_r - 1'b1;
              state_r <= CS_LOAD;
            end else if (bank_r != '0) begin
              spare_r <= SPARE_W'(SPARES - 1);
              bank_r  <= bank_r - 1'b1;
              state_r <= CS_LOAD;
            end else begin
              spare_r <= SPARE_W'(SPARES - 1);
              bank_r  <= BANK_W'(BANKS - 1);
              state_r <= pass_r ? CS_DRAIN : CS_UPDATE;
            end
          end
        end

        // Second pass reads the chains back through the compare
        CS_UPDATE: begin
          pass_r  <= 1'b1;
          state_r <= CS_LOAD;
        end

        CS_DRAIN: begin
          if (o_done) begin
            state_r <= CS_IDLE;
          end
        end

        default: state_r <= CS_IDLE;
      endcase
    end
  end

  // Fetch one record of every channel
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture_r <= 1'b0;
    end else begin
      capture_r <= issue;
      if (issue) begin
        capture_ch_r <= CH_W'(issue_r);
        capture_line_valid_r <= i_line_valid[{CH_W'(issue_r), bank_r}];
      end
      if ((state_r == CS_LOAD) && capture_r) begin
        chain_buf_r[capture_ch_r] <= capture_line_valid_r ? i_ram_line[spare_r] : '0;
      end
      if (state_r == CS_SHIFT) begin
        for (int c = 0; c < CHANNELS; c++) begin
          chain_buf_r[c] <= chain_buf_r[c] << 1;
        end
      end
    end
  end

  // Shift out most significant bit first
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shift_r  <= 1'b0;
      update_r <= 1'b0;
      sdo_r    <= '0;
    end else begin
      shift_r  <= (state_r == CS_SHIFT);
      update_r <= (state_r == CS_UPDATE);
      if (state_r == CS_SHIFT) begin
        sdo_bank_r  <= bank_r;
        sdo_spare_r <= spare_r;
        for (int c = 0; c < CHANNELS; c++) begin
          sdo_r[c] <= chain_buf_r[c][REP_REC_W-1];
        end
      end
    end
  end

  // Compare what returns on the read-back pass
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      compare_r    <= 1'b0;
      miscompare_r <= '0;
    end else begin
      compare_r       <= shift_r && pass_r && (state_r != CS_IDLE);
      miscompare_r    <= i_sdi ^ sdo_r;
      compare_bank_r  <= sdo_bank_r;
      compare_spare_r <= sdo_spare_r;
    end
  end

  // Find the first miscomparing channel
  always_comb begin
    first_miscompare = '0;
    for (int c = CHANNELS - 1; c >= 0; c--) begin
      if (miscompare_r[c]) begin
        first_miscompare = CH_W'(c);
      end
    end
  end

  // Let the last compares retire before finishing
  assign o_done = (state_r == CS_DRAIN) && !shift_r && !compare_r;

  assign o_ram_en = issue;
  assign o_ram_addr = {CH_W'(issue_r), bank_r};
  // Drop the strobes in the first reset cycle, as the array lanes do
  assign o_shift = shift_r && rst_n;
  assign o_update = update_r && rst_n;
  assign o_sdo = sdo_r;
  assign o_miscompare = compare_r && (miscompare_r != '0);
  assign o_miscompare_ch = first_miscompare;
  assign o_miscompare_bank = compare_bank_r;
  assign o_miscompare_spare = compare_spare_r;

`ifndef SYNTHESIS
  a_shift_not_update :
  assert property (@(posedge clk) disable iff (!rst_n) !(shift_r && update_r));
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) i_start |-> (state_r == CS_IDLE));
  a_compare_on_read_back :
  assert property (@(posedge clk) disable iff (!rst_n) compare_r |-> pass_r);
`endif

endmodule
