// Configuration registers

module aq_regs_cfg
  import aq_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              i_write,
    input  logic [       7:0] i_offset,
    input  logic [REG_DW-1:0] i_wdata,
    input  logic [REG_DW-1:0] i_wmask,
    output logic [REG_DW-1:0] o_rdata,
    output logic              o_hit,
    output cfg_t              o_cfg
);

  cfg_t cfg_r;
  logic [REG_DW-1:0] rdata;
  logic hit;
  logic [REG_DW-1:0] value;

  // Read by offset
  always_comb begin
    rdata = '0;
    hit   = 1'b1;
    unique case (i_offset)
      REG_MODE[7:0]:
      rdata = {
        20'h0, cfg_r.row_bin_shift, cfg_r.reread, 1'b0, cfg_r.ecc_on, cfg_r.folded, cfg_r.lockstep
      };
      REG_CHAN_ENABLE[7:0]: rdata = REG_DW'(cfg_r.chan_enable);
      REG_GEOMETRY[7:0]: begin
        rdata[4:0] = cfg_r.row_bits;
        rdata[10:8] = cfg_r.col_bits;
        rdata[16+:BANK_W] = cfg_r.banks_m1;
      end
      REG_ROW_PERM0[7:0]: rdata = REG_DW'(cfg_r.scramble.row_perm[5:0]);
      REG_ROW_PERM1[7:0]: rdata = REG_DW'(cfg_r.scramble.row_perm[11:6]);
      REG_ROW_PERM2[7:0]: rdata = REG_DW'(cfg_r.scramble.row_perm[16:12]);
      REG_ROW_XOR[7:0]: rdata = REG_DW'(cfg_r.scramble.row_xor);
      REG_COL_SCRAMBLE[7:0]: begin
        rdata[17:0]  = cfg_r.scramble.col_perm;
        rdata[29:24] = cfg_r.scramble.col_xor;
      end
      REG_TC_ROW[7:0]: rdata = REG_DW'(cfg_r.tc.row_mask);
      REG_TC_COL[7:0]: begin
        rdata[5:0] = cfg_r.tc.col_mask;
        rdata[8+:TC_BIT_W] = cfg_r.tc.bit_mask;
        rdata[16] = cfg_r.tc.invert;
      end
      REG_TIMING0[7:0]: begin
        rdata[5:0]   = cfg_r.timing.t_rcd;
        rdata[13:8]  = cfg_r.timing.t_rp;
        rdata[21:16] = cfg_r.timing.t_ras;
        rdata[29:24] = cfg_r.timing.t_wr;
      end
      REG_TIMING1[7:0]: rdata = REG_DW'(cfg_r.timing.t_rfc);
      REG_REFRESH[7:0]: rdata = cfg_r.timing.t_refi;
      REG_READ[7:0]: begin
        rdata[5:0]   = cfg_r.rd_latency;
        rdata[27:16] = cfg_r.rd_timeout;
      end
      REG_HANG[7:0]: rdata = REG_DW'(cfg_r.hang_limit);
      REG_FUSE_TIMEOUT[7:0]: rdata = REG_DW'(cfg_r.fuse_timeout);
      default: hit = 1'b0;
    endcase
  end

  // Merge the enabled byte lanes
  assign value = (rdata & ~i_wmask) | (i_wdata & i_wmask);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_r.chan_enable <= '1;
      cfg_r.lockstep <= 1'b0;
      cfg_r.ecc_on <= 1'b0;
      cfg_r.folded <= 1'b0;
      cfg_r.row_bits <= ROW_BITS_W'(ROW_W);
      cfg_r.col_bits <= COL_BITS_W'(COL_W);
      cfg_r.banks_m1 <= BANK_W'(BANKS - 1);
      for (int i = 0; i < ROW_W; i++) begin
        cfg_r.scramble.row_perm[i] <= ROW_PERM_W'(i);
      end
      cfg_r.scramble.row_xor <= '0;
      for (int i = 0; i < COL_W; i++) begin
        cfg_r.scramble.col_perm[i] <= COL_PERM_W'(i);
      end
      cfg_r.scramble.col_xor <= '0;
      cfg_r.tc <= '0;
      cfg_r.timing.t_rcd <= T_SHORT_W'(2);
      cfg_r.timing.t_rp <= T_SHORT_W'(2);
      cfg_r.timing.t_ras <= T_SHORT_W'(4);
      cfg_r.timing.t_wr <= T_SHORT_W'(2);
      cfg_r.timing.t_rfc <= T_RFC_W'(8);
      cfg_r.timing.t_refi <= '0;
      cfg_r.rd_latency <= LAT_W'(8);
      cfg_r.rd_timeout <= TIMEOUT_W'(255);
      cfg_r.reread <= '0;
      cfg_r.hang_limit <= HANG_W'(4096);
      cfg_r.row_bin_shift <= '0;
      cfg_r.fuse_timeout <= FUSE_TIMEOUT_W'(1024);
    end else if (i_write) begin
      unique case (i_offset)
        REG_MODE[7:0]: begin
          cfg_r.lockstep <= value[0];
          cfg_r.folded <= value[1];
          cfg_r.ecc_on <= value[2];
          cfg_r.reread <= value[7:4];
          cfg_r.row_bin_shift <= value[11:8];
        end
        REG_CHAN_ENABLE[7:0]: cfg_r.chan_enable <= value[CHANNELS-1:0];
        REG_GEOMETRY[7:0]: begin
          cfg_r.row_bits <= value[4:0];
          cfg_r.col_bits <= value[10:8];
          cfg_r.banks_m1 <= value[16+:BANK_W];
        end
        REG_ROW_PERM0[7:0]: begin
          for (int i = 0; i < 6; i++) begin
            cfg_r.scramble.row_perm[i] <= value[5*i+:5];
          end
        end
        REG_ROW_PERM1[7:0]: begin
          for (int i = 0; i < 6; i++) begin
            cfg_r.scramble.row_perm[6+i] <= value[5*i+:5];
          end
        end
        REG_ROW_PERM2[7:0]: begin
          for (int i = 0; i < 5; i++) begin
            cfg_r.scramble.row_perm[12+i] <= value[5*i+:5];
          end
        end
        REG_ROW_XOR[7:0]: cfg_r.scramble.row_xor <= value[ROW_W-1:0];
        REG_COL_SCRAMBLE[7:0]: begin
          cfg_r.scramble.col_perm <= value[17:0];
          cfg_r.scramble.col_xor  <= value[29:24];
        end
        REG_TC_ROW[7:0]: cfg_r.tc.row_mask <= value[ROW_W-1:0];
        REG_TC_COL[7:0]: begin
          cfg_r.tc.col_mask <= value[5:0];
          cfg_r.tc.bit_mask <= value[8+:TC_BIT_W];
          cfg_r.tc.invert   <= value[16];
        end
        REG_TIMING0[7:0]: begin
          cfg_r.timing.t_rcd <= value[5:0];
          cfg_r.timing.t_rp  <= value[13:8];
          cfg_r.timing.t_ras <= value[21:16];
          cfg_r.timing.t_wr  <= value[29:24];
        end
        REG_TIMING1[7:0]: cfg_r.timing.t_rfc <= value[T_RFC_W-1:0];
        REG_REFRESH[7:0]: cfg_r.timing.t_refi <= value;
        REG_READ[7:0]: begin
          cfg_r.rd_latency <= value[5:0];
          cfg_r.rd_timeout <= value[27:16];
        end
        REG_HANG[7:0]: cfg_r.hang_limit <= value[HANG_W-1:0];
        REG_FUSE_TIMEOUT[7:0]: cfg_r.fuse_timeout <= value[FUSE_TIMEOUT_W-1:0];
        default: ;
      endcase
    end
  end

  assign o_rdata = rdata;
  assign o_hit   = hit;
  assign o_cfg   = cfg_r;

`ifndef SYNTHESIS
  a_known_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(cfg_r));
`endif

endmodule
