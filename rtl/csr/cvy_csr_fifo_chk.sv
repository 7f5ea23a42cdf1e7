module cvy_csr_fifo_chk (
    clk,
    rst_n,
    push,
    pop,
    empty,
    full,
    count
);

  parameter DEPTH = 4;

  localparam COUNT_W = $clog2(DEPTH) + 1;

  input logic clk;
  input logic rst_n;
  input logic push;
  input logic pop;
  input logic empty;
  input logic full;
  input logic [COUNT_W-1:0] count;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); no_push_when_full :
  assert property (!(push && full));
  no_pop_when_empty :
  assert property (!(pop && empty));
  count_in_range :
  assert property (int'(count) <= DEPTH);
  count_follows :
  assert property (count == $past(count) + $past(push) - $past(pop) || $past(!rst_n));

endmodule

bind cvy_csr_fifo cvy_csr_fifo_chk #(.DEPTH(DEPTH)) u_csr_fifo_chk (.*);
