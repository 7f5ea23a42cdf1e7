module cvy_csr_log_chk (
    clk,
    rst_n,
    pop,
    take,
    cmt_ready,
    ing_ready,
    egr_ready,
    egr_pending,
    egr_grant,
    write_s2,
    wr_ptr_q,
    rd_ptr_now,
    count_now,
    pop_take,
    overwrite,
    entry_valid_q,
    logged
);

  `include "cvy_defs.vh"
  `include "cvy_regs.vh"

  localparam NUM_QUEUE = 3;
  localparam PTR_W = $clog2(LOG_DEPTH);
  localparam COUNT_W = PTR_W + 1;

  input logic clk;
  input logic rst_n;
  input logic pop;
  input logic [NUM_QUEUE-1:0] take;
  input logic cmt_ready;
  input logic ing_ready;
  input logic egr_ready;
  input logic [NUM_PORT-1:0] egr_pending;
  input logic [NUM_PORT-1:0] egr_grant;
  input logic write_s2;
  input logic [PTR_W-1:0] wr_ptr_q;
  input logic [PTR_W-1:0] rd_ptr_now;
  input logic [COUNT_W-1:0] count_now;
  input logic pop_take;
  input logic overwrite;
  input logic entry_valid_q;
  input logic logged;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // service: one entry per cycle, never idle with a drop waiting
  one_take :
  assert property ($onehot0(take));
  take_ready :
  assert property ((!take[0] || cmt_ready) && (!take[1] || ing_ready) && (!take[2] || egr_ready));
  work_conserving :
  assert property (cmt_ready || ing_ready || egr_ready |-> take != '0);
  one_grant :
  assert property ($onehot0(egr_grant));
  grant_pending :
  assert property ((egr_grant & ~egr_pending) == '0);
  grant_with_take :
  assert property ((egr_grant != '0) == take[2]);
  write_follows_take :
  assert property (write_s2 == $past(take != '0) || $past(!rst_n));

  // ring bookkeeping
  count_in_range :
  assert property (int'(count_now) <= LOG_DEPTH);
  pointers_match_count :
  assert property (wr_ptr_q - rd_ptr_now == count_now[PTR_W-1:0]);
  overwrite_only_full :
  assert property (overwrite |-> int'(count_now) == LOG_DEPTH && write_s2 && !pop_take);
  pop_needs_entry :
  assert property (pop_take |-> pop && count_now != '0);
  empty_pop_invalid :
  assert property (pop && count_now == '0 |=> ##1 !entry_valid_q);
  pop_loads_valid :
  assert property (pop_take |=> ##1 entry_valid_q);
  logged_is_write :
  assert property (logged == write_s2);

endmodule

bind cvy_csr_log cvy_csr_log_chk u_csr_log_chk (.*);
