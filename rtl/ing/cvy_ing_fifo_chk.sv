module cvy_ing_fifo_chk (
    clk,
    rst_n,
    push,
    pop,
    head_valid,
    free,
    out_valid,
    spare_valid,
    read_pending
);

  parameter int DEPTH = 32;

  localparam int COUNT_W = $clog2(DEPTH) + 1;

  input logic clk;
  input logic rst_n;
  input logic push;
  input logic pop;
  input logic head_valid;
  input logic [COUNT_W-1:0] free;
  input logic out_valid;
  input logic spare_valid;
  input logic read_pending;

  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> free != '0)
  else $error("record pushed into a full queue");

  no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid)
  else $error("record popped from an empty queue");

  free_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(free) <= DEPTH)
  else $error("queue count out of range");

  // the output stage takes every read without a check of its own
  read_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending |-> !spare_valid)
  else $error("read lands on a full output stage");

  spare_behind_out :
  assert property (@(posedge clk) disable iff (!rst_n) spare_valid |-> out_valid)
  else $error("spare entry without a head entry");

endmodule

bind cvy_ing_fifo cvy_ing_fifo_chk #(
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .pop(pop),
    .head_valid(head_valid),
    .free(free),
    .out_valid(out_valid),
    .spare_valid(spare_valid),
    .read_pending(read_pending)
);
