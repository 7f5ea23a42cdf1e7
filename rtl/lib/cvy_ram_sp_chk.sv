module cvy_ram_sp_chk (
    clk,
    en,
    addr
);

  parameter DEPTH = 256;

  localparam ADDR_W = $clog2(DEPTH);

  input logic clk;
  input logic en;
  input logic [ADDR_W-1:0] addr;

  default clocking cb @(posedge clk);
  endclocking

  // The wrapper has no reset. The first edge samples the enables before the
  // unit's asynchronous reset has cleared them (Verilator starts them from
  // random values), so every check starts at the second edge.
  logic armed;

  initial armed = 1'b0;

  always @(posedge clk) armed <= 1'b1;

  a_addr_known :
  assert property (armed && en |-> !$isunknown(addr))
  else $error("RAM accessed at an unknown address");

  // a depth that is no power of two leaves addresses without a word
  a_addr_range :
  assert property (armed && en |-> int'(addr) < DEPTH)
  else $error("RAM address %0d past the last word %0d", addr, DEPTH - 1);

endmodule

bind cvy_ram_sp cvy_ram_sp_chk #(.DEPTH(DEPTH)) u_cvy_ram_sp_chk (.*);
