module cvy_ing_res_chk (
    clk,
    rst_n,
    wr_sel,
    wr_fire,
    wr_done
);

  `include "cvy_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [NUM_CHAN-1:0] wr_sel;
  input logic wr_fire;
  input logic [NUM_CHAN-1:0] wr_done;

  write_select_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wr_sel))
  else $error("cell write selects more than one channel");

  write_done_fire :
  assert property (@(posedge clk) disable iff (!rst_n) wr_done == (wr_fire ? wr_sel : '0))
  else $error("cell write done differs from the write that fired");

endmodule

bind cvy_ing_res cvy_ing_res_chk u_res_chk (
    .clk(clk),
    .rst_n(rst_n),
    .wr_sel(wr_sel),
    .wr_fire(wr_fire),
    .wr_done(wr_done)
);
