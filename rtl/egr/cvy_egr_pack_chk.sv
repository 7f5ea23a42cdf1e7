module cvy_egr_pack_chk #(
    parameter RING_DEPTH = 512,
    parameter TF_DEPTH = 32
) (
    clk,
    rst_n,
    open,
    count,
    payload,
    limit,
    ring_used,
    tf_count,
    tf_push,
    pdu_valid,
    pdu_drop,
    ring_wr_en
);

  `include "cvy_defs.vh"

  localparam RING_W = $clog2(RING_DEPTH);
  localparam TF_CNT_W = $clog2(TF_DEPTH) + 1;

  input logic clk;
  input logic rst_n;
  input logic open;
  input logic [5:0] count;
  input logic [LEN_W-1:0] payload;
  input logic [LEN_W-1:0] limit;
  input logic [RING_W:0] ring_used;
  input logic [TF_CNT_W-1:0] tf_count;
  input logic tf_push;
  input logic pdu_valid;
  input logic pdu_drop;
  input logic ring_wr_en;

  // the open frame keeps to the tunnel limits
  a_pdu_limit :
  assert property (@(posedge clk) disable iff (!rst_n) open |-> count >= 1 && count <= TUN_MAX_PDUS);

  a_payload_limit :
  assert property (@(posedge clk) disable iff (!rst_n) open |-> payload <= limit);

  a_ring_range :
  assert property (@(posedge clk) disable iff (!rst_n) ring_used <= RING_DEPTH);

  // the open frame always has a closed-frame slot
  a_frame_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      tf_count + tf_push + open <= TF_DEPTH);

  a_drop_only_pdu :
  assert property (@(posedge clk) disable iff (!rst_n) pdu_drop |-> pdu_valid);

  // every PDU is either written to the ring or dropped
  a_taken_written :
  assert property (@(posedge clk) disable iff (!rst_n) pdu_valid && !pdu_drop |=> ring_wr_en);

  a_no_stray_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(pdu_valid && !pdu_drop) |=> !ring_wr_en);

endmodule

bind cvy_egr_pack cvy_egr_pack_chk #(
    .RING_DEPTH(RING_DEPTH),
    .TF_DEPTH(TF_DEPTH)
) u_pack_chk (
    .clk(clk),
    .rst_n(rst_n),
    .open(open),
    .count(count),
    .payload(payload),
    .limit(limit),
    .ring_used(ring_used),
    .tf_count(tf_count),
    .tf_push(tf_push),
    .pdu_valid(pdu_valid),
    .pdu_drop(pdu_drop),
    .ring_wr_en(ring_wr_en)
);
