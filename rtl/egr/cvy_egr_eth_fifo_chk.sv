module cvy_egr_eth_fifo_chk #(
    parameter DEPTH = 8,
    parameter WIDTH = 32
) (
    clk,
    rst_n,
    push,
    pop,
    head_valid,
    head_data,
    count,
    full
);

  input logic clk;
  input logic rst_n;
  input logic push;
  input logic pop;
  input logic head_valid;
  input logic [WIDTH-1:0] head_data;
  input logic [$clog2(DEPTH):0] count;
  input logic full;

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid);

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH);

  a_head_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> count != 0);

  // the head holds until it is popped
  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid && !pop |=> head_valid && $stable(
      head_data
  ));

endmodule

bind cvy_egr_eth_fifo cvy_egr_eth_fifo_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .pop(pop),
    .head_valid(head_valid),
    .head_data(head_data),
    .count(count),
    .full(full)
);
