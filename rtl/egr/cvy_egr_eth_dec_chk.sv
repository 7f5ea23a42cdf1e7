module cvy_egr_eth_dec_chk #(
    parameter DROP_DEPTH = 16,
    parameter DROP_CNT_W = 5
) (
    clk,
    rst_n,
    drop_push,
    drop_count,
    take_drop,
    take_walk,
    take_sent,
    sent,
    sent_count,
    drop_valid
);

  `include "cvy_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic drop_push;
  input logic [DROP_CNT_W-1:0] drop_count;
  input logic take_drop;
  input logic take_walk;
  input logic take_sent;
  input logic sent;
  input logic [5:0] sent_count;
  input logic drop_valid;

  // drops go out as fast as they come, so the drop queue stays nearly empty
  a_drop_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) drop_push |-> drop_count < DROP_DEPTH || take_drop);

  a_drop_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) drop_count <= 3);

  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({take_drop, take_walk, take_sent}));

  a_sent_count :
  assert property (@(posedge clk) disable iff (!rst_n) take_sent |-> sent_count != 0);

  a_sent_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) sent |-> sent_count != 6'h3f);

  a_drop_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) (take_drop || take_walk) |=> drop_valid);

endmodule

bind cvy_egr_eth_dec cvy_egr_eth_dec_chk #(
    .DROP_DEPTH(DROP_DEPTH),
    .DROP_CNT_W(DROP_CNT_W)
) u_dec_chk (
    .clk(clk),
    .rst_n(rst_n),
    .drop_push(drop_push),
    .drop_count(drop_count),
    .take_drop(take_drop),
    .take_walk(take_walk),
    .take_sent(take_sent),
    .sent(sent),
    .sent_count(sent_count),
    .drop_valid(drop_valid)
);
