module cvy_egr_decmerge_chk #(
    parameter NUM = 20,
    parameter OUT_DEPTH = 4,
    parameter OUT_PTR_W = 2,
    parameter OUT_USED_W = 3
) (
    clk,
    rst_n,
    req_valid,
    req_ready,
    head_valid,
    head_behind,
    head_handle,
    spare_valid,
    grant,
    grant_handle,
    room,
    issue,
    pop,
    issue_valid_s1,
    issue_pop_s1,
    issue_count_s1,
    out_fifo_count,
    out_rd_ptr,
    out_used,
    out_valid,
    out_ready,
    out_handle,
    out_count
);

  `include "cvy_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [NUM-1:0] req_valid;
  input logic [NUM-1:0] req_ready;
  input logic [NUM-1:0] head_valid;
  input logic [NUM-1:0] head_behind;
  input logic [NUM*CELL_IDX_W-1:0] head_handle;
  input logic [NUM-1:0] spare_valid;
  input logic [NUM-1:0] grant;
  input logic [CELL_IDX_W-1:0] grant_handle;
  input logic room;
  input logic issue;
  input logic [NUM-1:0] pop;
  input logic issue_valid_s1;
  input logic [NUM-1:0] issue_pop_s1;
  input logic [PORT_W-1:0] issue_count_s1;
  input logic [OUT_DEPTH*PORT_W-1:0] out_fifo_count;
  input logic [OUT_PTR_W-1:0] out_rd_ptr;
  input logic [OUT_USED_W-1:0] out_used;
  input logic out_valid;
  input logic out_ready;
  input logic [CELL_IDX_W-1:0] out_handle;
  input logic [PORT_W-1:0] out_count;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // arbitration
  a_one_grant :
  assert property ($onehot0(grant));

  a_grant_valid :
  assert property ((grant & ~head_valid) == '0);

  a_grant_when_valid :
  assert property ((head_valid != '0) |-> grant != '0);

  a_issue_pops_winner :
  assert property (issue |-> (pop & grant) == grant);

  a_no_pop_without_room :
  assert property (!room |-> pop == '0);

  a_slot_order :
  assert property ((spare_valid & ~head_valid) == '0);

  for (genvar i = 0; i < NUM; i++) begin : g_req
    // a head leaves only with the winner's handle, and every such head leaves
    a_pop_same :
    assert property (pop[i] |-> head_valid[i] && head_handle[i*CELL_IDX_W+:CELL_IDX_W] == grant_handle)
    else $error("requester %0d left with a handle other than the one issued", i);

    a_pop_all :
    assert property (issue && head_valid[i] &&
        head_handle[i*CELL_IDX_W+:CELL_IDX_W] == grant_handle |-> pop[i]);

    // within its class, a waiting head sees at most one issue to every other requester
    logic [$clog2(NUM+1)-1:0] passed_late;
    logic [$clog2(NUM+1)-1:0] passed_fresh;
    logic waiting;

    assign waiting = head_valid[i] && !pop[i];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passed_late  <= '0;
        passed_fresh <= '0;
      end else begin
        if (!waiting || !head_behind[i]) begin
          passed_late <= '0;
        end else if (issue && (grant & head_behind) != '0) begin
          passed_late <= passed_late + 1'b1;
        end
        if (!waiting || head_behind[i]) begin
          passed_fresh <= '0;
        end else if (issue && (grant & head_behind) == '0) begin
          passed_fresh <= passed_fresh + 1'b1;
        end
      end
    end

    a_fair_late :
    assert property (passed_late < NUM);

    a_fair_fresh :
    assert property (passed_fresh < NUM);
  end

  // issue stage and output queue
  a_count_matches :
  assert property (issue_valid_s1 |-> issue_count_s1 == $countones(issue_pop_s1));

  a_queue_room :
  assert property (issue_valid_s1 |-> out_used < OUT_DEPTH || (out_valid && out_ready));

  a_used_range :
  assert property (out_used <= OUT_DEPTH);

  a_out_count_range :
  assert property (out_valid |-> out_count >= 1 && out_count <= NUM)
  else $error("decrement of handle %0d by %0d", $sampled(out_handle), $sampled(out_count));

  a_out_stable :
  assert property (out_valid && !out_ready |=> out_valid && $stable({out_handle, out_count}));

  // every decrement taken from a requester leaves in exactly one count
  int unsigned accepted;
  int unsigned returned;
  int unsigned held;

  always_comb begin
    held = $countones(head_valid) + $countones(spare_valid);
    if (issue_valid_s1) begin
      held += $countones(issue_pop_s1);
    end
    for (int k = 0; k < OUT_DEPTH; k++) begin
      if (k < out_used) begin
        held += 32'(out_fifo_count[((32'(out_rd_ptr)+k)%OUT_DEPTH)*PORT_W+:PORT_W]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted <= 0;
      returned <= 0;
    end else begin
      accepted <= accepted + $countones(req_valid & req_ready);
      if (out_valid && out_ready) begin
        returned <= returned + 32'(out_count);
      end
    end
  end

  a_conserved :
  assert property (accepted - returned == held)
  else $error("%0d outstanding, %0d held", $sampled(accepted - returned), $sampled(held));

endmodule

bind cvy_egr_decmerge cvy_egr_decmerge_chk #(
    .NUM(NUM),
    .OUT_DEPTH(OUT_DEPTH),
    .OUT_PTR_W(OUT_PTR_W),
    .OUT_USED_W(OUT_USED_W)
) u_decmerge_chk (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid(req_valid),
    .req_ready(req_ready),
    .head_valid(head_valid),
    .head_behind(head_behind),
    .head_handle(head_handle),
    .spare_valid(spare_valid),
    .grant(grant),
    .grant_handle(grant_handle),
    .room(room),
    .issue(issue),
    .pop(pop),
    .issue_valid_s1(issue_valid_s1),
    .issue_pop_s1(issue_pop_s1),
    .issue_count_s1(issue_count_s1),
    .out_fifo_count(out_fifo_count),
    .out_rd_ptr(out_rd_ptr),
    .out_used(out_used),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_handle(out_handle),
    .out_count(out_count)
);
