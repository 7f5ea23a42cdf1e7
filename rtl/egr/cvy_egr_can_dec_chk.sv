module cvy_egr_can_dec_chk (
    clk,
    rst_n,
    drop_valid,
    drop_handle,
    done_valid,
    done_handle,
    drop_dec_valid,
    drop_dec_handle,
    done_dec_valid,
    done_dec_handle
);

  `include "cvy_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic drop_valid;
  input logic [CELL_IDX_W-1:0] drop_handle;
  input logic done_valid;
  input logic [CELL_IDX_W-1:0] done_handle;
  input logic drop_dec_valid;
  input logic [CELL_IDX_W-1:0] drop_dec_handle;
  input logic done_dec_valid;
  input logic [CELL_IDX_W-1:0] done_dec_handle;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // every drop and every sent frame leaves in the next cycle
  a_drop_passed :
  assert property (drop_valid |=> drop_dec_valid && drop_dec_handle == $past(drop_handle));

  a_done_passed :
  assert property (done_valid |=> done_dec_valid && done_dec_handle == $past(done_handle));

  a_no_extra :
  assert property (!drop_valid && !done_valid |=> !drop_dec_valid && !done_dec_valid);

  // a frame is dropped or sent by this bus, never both at once
  a_one_outcome :
  assert property (drop_dec_valid && done_dec_valid |-> drop_dec_handle != done_dec_handle);

endmodule

bind cvy_egr_can_dec cvy_egr_can_dec_chk u_dec_chk (
    .clk(clk),
    .rst_n(rst_n),
    .drop_valid(drop_valid),
    .drop_handle(drop_handle),
    .done_valid(done_valid),
    .done_handle(done_handle),
    .drop_dec_valid(drop_dec_valid),
    .drop_dec_handle(drop_dec_handle),
    .done_dec_valid(done_dec_valid),
    .done_dec_handle(done_dec_handle)
);
