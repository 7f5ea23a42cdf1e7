module cvy_mac_fifo_chk (
    clk,
    rst_n,
    push,
    pop,
    pop_valid,
    full
);

  input logic clk;
  input logic rst_n;
  input logic push;
  input logic pop;
  input logic pop_valid;
  input logic full;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_push_known :
  assert property (!$isunknown(push))
  else $error("push unknown");

  a_pop_known :
  assert property (!$isunknown(pop))
  else $error("pop unknown");

  // at most one entry per lane, so the queue never fills
  a_pop_valid_known :
  assert property (!$isunknown(pop_valid))
  else $error("pop_valid unknown");

  a_no_overflow :
  assert property (push |-> !full)
  else $error("push into a full queue");

endmodule

bind cvy_mac_fifo cvy_mac_fifo_chk u_cvy_mac_fifo_chk (.*);
