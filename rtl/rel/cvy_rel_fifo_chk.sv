module cvy_rel_fifo_chk (
    clk,
    rst_n,
    push,
    pop,
    head_valid,
    count,
    count_up,
    count_down
);

  parameter DEPTH = 256;

  localparam COUNT_W = $clog2(DEPTH) + 1;

  input wire clk;
  input wire rst_n;
  input wire push;
  input wire pop;
  input wire head_valid;
  input wire [COUNT_W-1:0] count;
  input wire [COUNT_W-1:0] count_up;
  input wire [COUNT_W-1:0] count_down;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_no_overflow :
  assert property (push && !pop |-> count < DEPTH)
  else $error("push into a full release fifo");

  a_pop_head :
  assert property (pop |-> head_valid)
  else $error("pop without a head");

  a_head_counted :
  assert property (head_valid |-> count != 0);

  a_count_neighbours :
  assert property (count_up == count + 1'b1 && count_down == count - 1'b1)
  else $error("count neighbours out of step");

endmodule

bind cvy_rel_fifo cvy_rel_fifo_chk #(
    .DEPTH(DEPTH)
) u_cvy_rel_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .pop(pop),
    .head_valid(head_valid),
    .count(count),
    .count_up(count_up),
    .count_down(count_down)
);
