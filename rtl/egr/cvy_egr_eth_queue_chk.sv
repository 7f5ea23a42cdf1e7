module cvy_egr_eth_queue_chk (
    clk,
    rst_n,
    count0,
    count1,
    count2,
    count3,
    enq_valid,
    enq_drop,
    pop_s0,
    pop_class,
    job_valid,
    job_ready,
    job_tunnel,
    job_handle,
    read_s1,
    job_ahead,
    job_started
);

  `include "cvy_defs.vh"

  localparam CNT_W = $clog2(ETHQ_DEPTH) + 1;

  input logic clk;
  input logic rst_n;
  input logic [CNT_W-1:0] count0;
  input logic [CNT_W-1:0] count1;
  input logic [CNT_W-1:0] count2;
  input logic [CNT_W-1:0] count3;
  input logic enq_valid;
  input logic enq_drop;
  input logic pop_s0;
  input logic [ETH_CLASS_W-1:0] pop_class;
  input logic job_valid;
  input logic job_ready;
  input logic job_tunnel;
  input logic [CELL_IDX_W-1:0] job_handle;
  input logic read_s1;
  input logic job_ahead;
  input logic job_started;

  logic [CNT_W-1:0] count[NUM_CLASS];

  assign count[0] = count0;
  assign count[1] = count1;
  assign count[2] = count2;
  assign count[3] = count3;

  for (genvar c = 0; c < NUM_CLASS; c++) begin : g_class
    a_count_range :
    assert property (@(posedge clk) disable iff (!rst_n) count[c] <= ETHQ_DEPTH);
  end

  a_drop_only_enq :
  assert property (@(posedge clk) disable iff (!rst_n) enq_drop |-> enq_valid);

  // no pop from an empty class, and never past a higher non-empty class
  a_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) pop_s0 |-> count[pop_class] != 0);

  a_strict_priority :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_s0 |-> (pop_class == 2'd3) || ((count3 == 0) &&
      ((pop_class == 2'd2) || ((count2 == 0) && ((pop_class == 2'd1) || (count1 == 0))))));

  a_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job_ready |=> job_valid && $stable(
      job_tunnel
  ) && $stable(
      job_handle
  ));

  a_ready_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) job_ready |-> job_valid);

  // one job at a time between the class queues and the pacer
  a_one_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) pop_s0 |-> !job_ahead);

  a_job_covered :
  assert property (@(posedge clk) disable iff (!rst_n) read_s1 || job_valid |-> job_ahead);

  a_start_of_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_started |-> job_ahead && !read_s1 && !job_valid);

endmodule

bind cvy_egr_eth_queue cvy_egr_eth_queue_chk u_queue_chk (
    .clk(clk),
    .rst_n(rst_n),
    .count0(count[0]),
    .count1(count[1]),
    .count2(count[2]),
    .count3(count[3]),
    .enq_valid(enq_valid),
    .enq_drop(enq_drop),
    .pop_s0(pop_s0),
    .pop_class(pop_class),
    .job_valid(job_valid),
    .job_ready(job_ready),
    .job_tunnel(job_tunnel),
    .job_handle(job_handle),
    .read_s1(read_s1),
    .job_ahead(job_ahead),
    .job_started(job_started)
);
