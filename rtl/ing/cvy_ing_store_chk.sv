module cvy_ing_store_chk (
    clk,
    rst_n,
    phase_from,
    need,
    first,
    work,
    any_open,
    later,
    spec_pending,
    rec_close_valid,
    close_ok,
    head_ok,
    entry,
    keyed,
    pop_req,
    pop_grant,
    pop_empty,
    wr_req,
    wr_done,
    desc_req,
    desc_grant,
    abort_req,
    abort_grant,
    step_done,
    end_merge,
    head_pop
);

  parameter int NUM_PHASE = 8;
  parameter int PHASE_W = 4;
  parameter logic [PHASE_W-1:0] PH_SPEC = 4'd0;
  parameter logic [PHASE_W-1:0] PH_HEAD = 4'd5;

  input logic clk;
  input logic rst_n;
  input logic [NUM_PHASE:0] phase_from;
  input logic [NUM_PHASE:0] need;
  input logic [NUM_PHASE:0] first;
  input logic work;
  input logic any_open;
  input logic later;
  input logic spec_pending;
  input logic rec_close_valid;
  input logic close_ok;
  input logic head_ok;
  input logic entry;
  input logic keyed;
  input logic pop_req;
  input logic pop_grant;
  input logic pop_empty;
  input logic wr_req;
  input logic wr_done;
  input logic desc_req;
  input logic desc_grant;
  input logic abort_req;
  input logic abort_grant;
  input logic step_done;
  input logic end_merge;
  input logic head_pop;

  // phase set
  phase_from_upward :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_from[NUM_PHASE] && ((phase_from[NUM_PHASE-1:0] & ~phase_from[NUM_PHASE:1]) == '0))
  else $error("phases ahead are not every phase from the current one up");

  pop_not_last :
  assert property (@(posedge clk) disable iff (!rst_n) pop_req |-> later)
  else $error("pop phase is the last of its record");

  entry_keyed :
  assert property (@(posedge clk) disable iff (!rst_n) entry |-> keyed)
  else $error("entry without a key");

  // head need taken without the pending speculative abort
  head_need :
  assert property (@(posedge clk) disable iff (!rst_n)
      !spec_pending |-> need[PH_HEAD] == (rec_close_valid && close_ok && !head_ok))
  else $error("head pop need differs from the close outcome");

  spec_first :
  assert property (@(posedge clk) disable iff (!rst_n) spec_pending |-> first[PH_SPEC])
  else $error("pending speculative abort is not the current phase");

  // grants
  pop_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) pop_grant || pop_empty |-> pop_req)
  else $error("cell pop answered without a request");

  write_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) wr_done |-> wr_req)
  else $error("cell write done without a request");

  desc_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) desc_grant |-> desc_req)
  else $error("descriptor granted without a request");

  abort_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) abort_grant |-> abort_req)
  else $error("abort granted without a request");

  head_pop_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_pop == (work && (!any_open || (step_done && (!later || end_merge)))))
  else $error("record pop differs from its last step");

endmodule

bind cvy_ing_store cvy_ing_store_chk #(
    .NUM_PHASE(NUM_PHASE),
    .PHASE_W(PHASE_W),
    .PH_SPEC(PH_SPEC),
    .PH_HEAD(PH_HEAD)
) u_store_chk (
    .clk(clk),
    .rst_n(rst_n),
    .phase_from(phase_from),
    .need(need),
    .first(first),
    .work(work),
    .any_open(any_open),
    .later(later),
    .spec_pending(spec_pending),
    .rec_close_valid(rec_close_valid),
    .close_ok(close_ok),
    .head_ok(head_ok),
    .entry(entry),
    .keyed(keyed),
    .pop_req(pop_req),
    .pop_grant(pop_grant),
    .pop_empty(pop_empty),
    .wr_req(wr_req),
    .wr_done(wr_done),
    .desc_req(desc_req),
    .desc_grant(desc_grant),
    .abort_req(abort_req),
    .abort_grant(abort_grant),
    .step_done(step_done),
    .end_merge(end_merge),
    .head_pop(head_pop)
);
