module cvy_sta_lkreq_chk (
    clk,
    rst_n,
    lk_grant,
    valid_s1,
    kinfo_wr_en,
    fifo_used,
    fifo_pop
);

  `include "cvy_defs.vh"

  localparam FIFO_PTR_W = 3;
  localparam FIFO_DEPTH = 4;

  input wire clk;
  input wire rst_n;
  input wire [NUM_CHAN-1:0] lk_grant;
  input wire valid_s1;
  input wire kinfo_wr_en;
  input wire [FIFO_PTR_W-1:0] fifo_used;
  input wire fifo_pop;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_one_grant :
  assert property ($onehot0(lk_grant));

  a_fifo_bound :
  assert property (fifo_used <= FIFO_DEPTH)
  else $error("lookup fifo holds %0d", $sampled(fifo_used));

  a_no_push_when_full :
  assert property (kinfo_wr_en && !fifo_pop |-> fifo_used < FIFO_DEPTH)
  else $error("lookup fifo overflow");

  a_no_pop_when_empty :
  assert property (fifo_pop |-> fifo_used != 0);

  a_credit :
  assert property ((fifo_used + valid_s1 + kinfo_wr_en) <= FIFO_DEPTH);

endmodule

bind cvy_sta_lkreq cvy_sta_lkreq_chk u_cvy_sta_lkreq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lk_grant(lk_grant),
    .valid_s1(valid_s1),
    .kinfo_wr_en(kinfo_wr_en),
    .fifo_used(fifo_used),
    .fifo_pop(fifo_pop)
);
