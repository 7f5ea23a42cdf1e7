module cvy_rel_queue_chk (
    clk,
    rst_n,
    push,
    pop,
    head_valid,
    take,
    offer_select,
    offer_valid,
    count
);

  parameter DEPTH = 64;

  localparam COUNT_W = $clog2(DEPTH) + 1;

  input wire clk;
  input wire rst_n;
  input wire push;
  input wire pop;
  input wire head_valid;
  input wire take;
  input wire [1:0] offer_select;
  input wire [1:0] offer_valid;
  input wire [COUNT_W-1:0] count;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_no_overflow :
  assert property (push && !pop |-> count < DEPTH)
  else $error("push into a full release fifo");

  a_pop_head :
  assert property (pop |-> head_valid)
  else $error("release fifo popped without a head");

  a_take_offer :
  assert property (take |-> (offer_select & offer_valid) != 2'b00)
  else $error("release fifo taken without an offer");

  a_take_popped :
  assert property (take |=> pop);

  a_select_one_hot :
  assert property (offer_select == 2'b01 || offer_select == 2'b10);

endmodule

bind cvy_rel_queue cvy_rel_queue_chk #(
    .DEPTH(DEPTH)
) u_cvy_rel_queue_chk (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .pop(pop),
    .head_valid(head_valid),
    .take(take),
    .offer_select(offer_select),
    .offer_valid(offer_valid),
    .count(count)
);
