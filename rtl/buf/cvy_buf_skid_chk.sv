module cvy_buf_skid_chk (
    clk,
    rst_n,
    out_valid,
    out_ready,
    out_data,
    spare_valid
);

  parameter WIDTH = 8;

  input logic clk;
  input logic rst_n;
  input logic out_valid;
  input logic out_ready;
  input logic [WIDTH-1:0] out_data;
  input logic spare_valid;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_head_hold :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data))
  else $error("buffer head changed while waiting");

  a_spare_behind_head :
  assert property (spare_valid |-> out_valid)
  else $error("buffer spare held without a head");

endmodule

bind cvy_buf_skid cvy_buf_skid_chk #(.WIDTH(WIDTH)) u_cvy_buf_skid_chk (.*);
