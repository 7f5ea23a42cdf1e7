module cvy_ram_tp_packed_chk (
    clk,
    rd_en,
    rd_addr,
    wr_en,
    wr_addr
);

  parameter DEPTH = 64;
  parameter LANES = 16;

  localparam ADDR_W = $clog2(DEPTH);

  input logic clk;
  input logic rd_en;
  input logic [ADDR_W-1:0] rd_addr;
  input logic wr_en;
  input logic [ADDR_W-1:0] wr_addr;

  default clocking cb @(posedge clk);
  endclocking

  // The wrapper has no reset. The first edge samples the enables before the
  // unit's asynchronous reset has cleared them (Verilator starts them from
  // random values), so every check starts at the second edge.
  logic armed;

  initial armed = 1'b0;

  always @(posedge clk) armed <= 1'b1;

  a_rd_addr_known :
  assert property (armed && rd_en |-> !$isunknown(rd_addr))
  else $error("RAM read at an unknown address");

  a_wr_addr_known :
  assert property (armed && wr_en |-> !$isunknown(wr_addr))
  else $error("RAM written at an unknown address");

  // a depth that is no power of two leaves addresses without a word
  a_rd_addr_range :
  assert property (armed && rd_en |-> int'(rd_addr) < DEPTH)
  else $error("RAM read address %0d past the last word %0d", rd_addr, DEPTH - 1);

  a_wr_addr_range :
  assert property (armed && wr_en |-> int'(wr_addr) < DEPTH)
  else $error("RAM write address %0d past the last word %0d", wr_addr, DEPTH - 1);

  // the entry index is split into word and lane bits
  initial begin
    a_lanes_power_of_two :
    assert (LANES >= 2 && (LANES & (LANES - 1)) == 0)
    else $error("LANES %0d is not a power of two above 1", LANES);
  end

endmodule

bind cvy_ram_tp_packed cvy_ram_tp_packed_chk #(
    .DEPTH(DEPTH),
    .LANES(LANES)
) u_cvy_ram_tp_packed_chk (.*);
