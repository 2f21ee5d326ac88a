// Fuse macro with a four-phase handshake

`timescale 1ps / 1ps

module aq_fuse_model
  import aq_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               i_req,
    output logic               o_ack,
    input  logic               i_write,
    input  logic [FUSE_AW-1:0] i_addr,
    input  logic [FUSE_DW-1:0] i_wdata,
    output logic [FUSE_DW-1:0] o_rdata
);

  typedef struct {
    longint cycle;
    bit write;
    int addr;
    logic [FUSE_DW-1:0] data;
  } fuse_access_t;

  // Contents and injected defects
  logic [FUSE_DW-1:0] fuses[longint];
  int unsigned delay = 2;
  bit silent = 0;
  bit hold_ack = 0;
  logic [FUSE_DW-1:0] stuck_zero = '0;

  // Results seen at the port
  fuse_access_t accesses[$];
  int unsigned writes = 0;
  int unsigned reads = 0;
  int unsigned abandoned = 0;
  longint req_rise = -1;
  longint req_fall = -1;
  int unsigned errors = 0;

  longint cycle = 0;
  int unsigned wait_left = 0;
  int unsigned reset_cycles = 0;
  bit req_r = 0;
  int unsigned ack_edges = 0;
  logic write_r = 0;
  logic [FUSE_AW-1:0] addr_r = '0;
  logic [FUSE_DW-1:0] wdata_r = '0;

  initial begin
    o_ack   = 0;
    o_rdata = '0;
  end

  function automatic void violation(string text);
    errors++;
    if (errors <= 20) $display("ERROR fuse cycle %0d: %s", cycle, text);
  endfunction

  function automatic void preload(int address, logic [FUSE_DW-1:0] value);
    fuses[address] = value;
  endfunction

  function automatic void clear_counts();
    accesses.delete();
    writes = 0;
    reads = 0;
    abandoned = 0;
    errors = 0;
  endfunction

  function automatic logic [FUSE_DW-1:0] word(int address);
    return fuses.exists(address) ? fuses[address] : '0;
  endfunction

  // A word that is neither blank nor a record with bits 31 to 19 clear
  function automatic bit damaged(logic [FUSE_DW-1:0] value);
    return value != '0 && (!value[REP_REC_W-1] || value[FUSE_DW-1:REP_REC_W] != '0);
  endfunction

  always @(posedge clk) begin
    cycle++;
    reset_cycles = rst_n ? 0 : reset_cycles + 1;

    // Check the handshake
    if (reset_cycles > 3 && i_req) violation("request in reset");
    if (i_req && !req_r && o_ack) violation("request raised before the acknowledge fell");
    if (i_req && req_r && (i_write !== write_r || i_addr !== addr_r || (i_write && i_wdata !== wdata_r)))
      violation("write, address or data changed while the request was held");
    // The engine registers the acknowledge, so the request may stay up for one more edge
    if (i_req && o_ack && ack_edges >= 2) violation("request held after the acknowledge was seen");
    if (!i_req && req_r && !o_ack) abandoned++;
    if (i_req && !req_r) req_rise = cycle;
    if (!i_req && req_r) req_fall = cycle;
    ack_edges = (i_req && o_ack) ? ack_edges + 1 : 0;
    req_r    = i_req;
    write_r  = i_write;
    addr_r   = i_addr;
    wdata_r  = i_wdata;

    // Answer a request after the delay; bits can only be blown, never cleared
    if (i_req && !o_ack) begin
      if (wait_left == 0) wait_left = delay + 1;
      wait_left--;
      if (wait_left == 0 && !silent) begin
        if (i_write) begin
          if (damaged(word(i_addr)))
            violation($sformatf(
                      "write of %08h to damaged word %0h (%08h)", i_wdata, i_addr, word(i_addr)));
          fuses[i_addr] = word(i_addr) | (i_wdata & ~stuck_zero);
          writes++;
        end else begin
          o_rdata <= word(i_addr);
          reads++;
        end
        accesses.push_back('{cycle: cycle, write: i_write, addr: int'(i_addr),
                           data: i_write ? i_wdata : word(i_addr)});
        o_ack <= 1;
      end
    end else if (!i_req && o_ack && !hold_ack) o_ack <= 0;
    if (!i_req) wait_left = 0;
  end

endmodule
