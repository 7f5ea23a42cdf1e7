module cvy_egr_eth_dec_chk (
    clk,
    rst_n,
    ref_dec_valid,
    ref_dec_ready,
    ref_dec_handle,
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
  input logic ref_dec_valid;
  input logic ref_dec_ready;
  input logic [CELL_IDX_W-1:0] ref_dec_handle;
  input logic take_drop;
  input logic take_walk;
  input logic take_sent;
  input logic sent;
  input logic [5:0] sent_count;
  input logic drop_valid;

  a_dec_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_dec_valid && !ref_dec_ready |=> ref_dec_valid && $stable(
      ref_dec_handle
  ));

  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({take_drop, take_walk, take_sent}));

  a_sent_count :
  assert property (@(posedge clk) disable iff (!rst_n) take_sent |-> sent_count != 0);

  a_sent_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) sent |-> sent_count != 6'h3f);

  a_drop_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) (take_drop || take_walk) |=> drop_valid);

endmodule

bind cvy_egr_eth_dec cvy_egr_eth_dec_chk u_dec_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ref_dec_valid(ref_dec_valid),
    .ref_dec_ready(ref_dec_ready),
    .ref_dec_handle(ref_dec_handle),
    .take_drop(take_drop),
    .take_walk(take_walk),
    .take_sent(take_sent),
    .sent(sent),
    .sent_count(sent_count),
    .drop_valid(drop_valid)
);
