module cvy_sta_roq_chk (
    clk,
    rst_n,
    init_done,
    pdu_valid,
    end_valid,
    room,
    lk_grant,
    res_valid,
    cmt_grant,
    cmt_ready,
    wr_ptr,
    wr_ptr_key,
    lk_ptr,
    res_ptr,
    pdu_ptr,
    end_ptr,
    head,
    end_wr,
    end_rd,
    end_closes,
    retire_ptr,
    walk_ptr,
    rewind
);

  `include "cvy_defs.vh"

  parameter DEPTH = ROQ_ETH_DEPTH;

  localparam PTR_W = ROQ_IDX_W + 1;
  localparam [PTR_W-1:0] FULL = DEPTH;

  input wire clk;
  input wire rst_n;
  input wire init_done;
  input wire pdu_valid;
  input wire end_valid;
  input wire room;
  input wire lk_grant;
  input wire res_valid;
  input wire cmt_grant;
  input wire cmt_ready;
  input wire [PTR_W-1:0] wr_ptr;
  input wire [PTR_W-1:0] wr_ptr_key;
  input wire [PTR_W-1:0] lk_ptr;
  input wire [PTR_W-1:0] res_ptr;
  input wire [PTR_W-1:0] pdu_ptr;
  input wire [PTR_W-1:0] end_ptr;
  input wire [PTR_W-1:0] head;
  input wire [ROQ_IDX_W-1:0] end_wr;
  input wire [ROQ_IDX_W-1:0] end_rd;
  input wire end_closes;
  input wire [PTR_W-1:0] retire_ptr;
  input wire [PTR_W-1:0] walk_ptr;
  input wire rewind;

  // distances from the head, all pointers only move forward
  wire [PTR_W-1:0] used = wr_ptr - head;
  wire [PTR_W-1:0] looked = lk_ptr - head;
  wire [PTR_W-1:0] resolved = res_ptr - head;
  wire [PTR_W-1:0] completed = pdu_ptr - head;
  wire [PTR_W-1:0] closed = end_ptr - head;
  wire [PTR_W-1:0] records = {1'b0, end_wr - end_rd};
  wire [PTR_W-1:0] held = wr_ptr - retire_ptr;
  wire [PTR_W-1:0] granted = head - retire_ptr;
  wire [PTR_W-1:0] walked = walk_ptr - head;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ingress obligations
  a_pdu_has_entry :
  assert property (pdu_valid |-> (pdu_ptr != wr_ptr_key))
  else $error("pdu message without an open entry");

  a_end_after_pdu :
  assert property (end_valid |-> ((pdu_ptr + pdu_valid) == wr_ptr_key))
  else $error("end message closes an entry without its pdu");

  // lookup obligations
  a_res_expected :
  assert property (res_valid |-> (res_ptr != lk_ptr))
  else $error("lookup result with no request outstanding");

  // queue invariants
  a_no_overflow :
  assert property (held <= FULL)
  else $error("reorder queue holds %0d entries", $sampled(held));

  // granted entries wait for their outcome within the commit pipeline
  a_granted :
  assert property ((granted <= held) && (granted <= 8))
  else $error("%0d entries granted without an outcome", $sampled(granted));

  a_walk_order :
  assert property ((walked <= resolved) && (walked <= completed))
  else $error("MAC request walk past the lookup results or pdu messages");

  // a PDU turned stale in the cycle of its grant commits on its present result
  a_grant_walked :
  assert property (cmt_grant && !rewind |-> (walked != 0))
  else $error("commit of an entry the MAC request walk has not passed");

  a_room_no_keys_before_init :
  assert property (!init_done |-> !room);

  a_order :
  assert property ((looked <= used) && (resolved <= looked) && (completed <= used) &&
                   (closed <= completed))
  else $error("queue pointers out of order");

  a_records :
  assert property (records <= closed)
  else $error("more end records than closed entries");

  a_lookup_only_pending :
  assert property (lk_grant |-> (lk_ptr != wr_ptr));

  a_commit_ready :
  assert property (cmt_grant |-> cmt_ready && (resolved != 0) && (completed != 0) && (closed != 0))
  else $error("commit of an entry that is not complete");

  a_record_for_closed :
  assert property (end_closes |-> (records < FULL));

endmodule

bind cvy_sta_roq cvy_sta_roq_chk #(
    .DEPTH(DEPTH)
) u_cvy_sta_roq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .pdu_valid(pdu_valid),
    .end_valid(end_valid),
    .room(room),
    .lk_grant(lk_grant),
    .res_valid(res_valid),
    .cmt_grant(cmt_grant),
    .cmt_ready(cmt_ready),
    .wr_ptr(wr_ptr),
    .wr_ptr_key(wr_ptr_key),
    .lk_ptr(lk_ptr),
    .res_ptr(res_ptr),
    .pdu_ptr(pdu_ptr),
    .end_ptr(end_ptr),
    .head(head),
    .end_wr(end_wr),
    .end_rd(end_rd),
    .end_closes(end_closes),
    .retire_ptr(retire_ptr),
    .walk_ptr(walk_ptr),
    .rewind(rewind)
);
