module cvy_ing_fifo_chk (
    clk,
    rst_n,
    push,
    pop,
    head_valid,
    free,
    popped,
    slot_count,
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
  input logic popped;
  input logic [2:0] slot_count;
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

  // the output slots take every read without a check of their own
  read_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending |-> slot_count - popped < 4)
  else $error("read lands on full output slots");

  head_valid_count :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid == (slot_count - popped != 0))
  else $error("head valid out of step with the output slots");

  popped_held :
  assert property (@(posedge clk) disable iff (!rst_n) popped |-> slot_count != 0)
  else $error("pop taken from empty output slots");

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
    .popped(popped),
    .slot_count(slot_count),
    .read_pending(read_pending)
);
