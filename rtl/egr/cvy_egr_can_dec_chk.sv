module cvy_egr_can_dec_chk #(
    parameter DROP_DEPTH = 16,
    parameter DROP_PTR_W = 4
) (
    clk,
    rst_n,
    drop_valid,
    fifo_wr_ptr,
    fifo_rd_ptr,
    take_drop,
    take_done,
    done_valid,
    done_handle,
    ref_dec_valid,
    ref_dec_ready
);

  `include "cvy_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic drop_valid;
  input logic [DROP_PTR_W:0] fifo_wr_ptr;
  input logic [DROP_PTR_W:0] fifo_rd_ptr;
  input logic take_drop;
  input logic take_done;
  input logic done_valid;
  input logic [CELL_IDX_W-1:0] done_handle;
  input logic ref_dec_valid;
  input logic ref_dec_ready;

  logic [DROP_PTR_W:0] fifo_count;

  assign fifo_count = fifo_wr_ptr - fifo_rd_ptr;

  // drop fifo
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= DROP_DEPTH);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_valid |-> fifo_count < DROP_DEPTH || take_drop);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) take_drop |-> fifo_count != 0);

  // one source into the output register at a time
  a_one_take :
  assert property (@(posedge clk) disable iff (!rst_n) !(take_drop && take_done));

  a_take_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (take_drop || take_done) |-> !ref_dec_valid || ref_dec_ready);

  // sent handoff holds until taken
  a_done_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid && !take_done |=> done_valid && $stable(
      done_handle
  ));

endmodule

bind cvy_egr_can_dec cvy_egr_can_dec_chk #(
    .DROP_DEPTH(DROP_DEPTH),
    .DROP_PTR_W(DROP_PTR_W)
) u_dec_chk (
    .clk(clk),
    .rst_n(rst_n),
    .drop_valid(drop_valid),
    .fifo_wr_ptr(fifo_wr_ptr),
    .fifo_rd_ptr(fifo_rd_ptr),
    .take_drop(take_drop),
    .take_done(take_done),
    .done_valid(done_valid),
    .done_handle(done_handle),
    .ref_dec_valid(ref_dec_valid),
    .ref_dec_ready(ref_dec_ready)
);
