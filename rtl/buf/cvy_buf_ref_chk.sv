module cvy_buf_ref_chk (
    clk,
    rst_n,
    op_valid_s2,
    op_set_s2,
    op_handle_s2,
    old_count_s2,
    dec_count_s2
);

  `include "cvy_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic op_valid_s2;
  input logic op_set_s2;
  input logic [CELL_IDX_W-1:0] op_handle_s2;
  input logic [PORT_W-1:0] old_count_s2;
  input logic [PORT_W-1:0] dec_count_s2;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_no_underflow :
  assert property (op_valid_s2 && !op_set_s2 |-> old_count_s2 >= dec_count_s2)
  else
    $error(
        "handle %0d decremented by %0d, below zero", $sampled(op_handle_s2), $sampled(dec_count_s2)
    );

  a_dec_nonzero :
  assert property (op_valid_s2 && !op_set_s2 |-> dec_count_s2 != '0)
  else $error("decrement of handle %0d by zero", $sampled(op_handle_s2));

  a_count_known :
  assert property (op_valid_s2 && !op_set_s2 |-> !$isunknown(old_count_s2))
  else $error("reference count of handle %0d decremented before it was set", op_handle_s2);

endmodule

bind cvy_buf_ref cvy_buf_ref_chk u_cvy_buf_ref_chk (.*);
