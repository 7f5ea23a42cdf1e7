module cvy_egr_pack_chk #(
    parameter RING_DEPTH = 512,
    parameter TF_DEPTH = 32,
    parameter PDU_HDR_BYTES = 11
) (
    clk,
    rst_n,
    time_low,
    cfg_flush_ns,
    take,
    append,
    age,
    expired,
    open,
    count,
    payload,
    cfg_udp,
    pdu_len,
    ring_used,
    tf_count,
    tf_push,
    pdu_valid,
    pdu_drop,
    ring_wr_en,
    room_etype,
    room_udp
);

  `include "cvy_defs.vh"

  localparam RING_W = $clog2(RING_DEPTH);
  localparam TF_CNT_W = $clog2(TF_DEPTH) + 1;
  localparam ELAPSED_W = 33;
  localparam IP_UDP_BYTES = 28;
  localparam [LEN_W-1:0] LIMIT_ETYPE = TUN_MAX_PAYLOAD;
  localparam [LEN_W-1:0] LIMIT_UDP = TUN_MAX_PAYLOAD - IP_UDP_BYTES;
  localparam [LEN_W:0] UDP_BYTES = IP_UDP_BYTES;

  input logic clk;
  input logic rst_n;
  input logic [ELAPSED_W-1:0] time_low;
  input logic [31:0] cfg_flush_ns;
  input logic take;
  input logic [LEN_W:0] room_etype;
  input logic [LEN_W:0] room_udp;
  input logic append;
  input logic [1:0] age;
  input logic expired;
  input logic open;
  input logic [5:0] count;
  input logic [LEN_W-1:0] payload;
  input logic cfg_udp;
  input logic [6:0] pdu_len;
  input logic [RING_W:0] ring_used;
  input logic [TF_CNT_W-1:0] tf_count;
  input logic tf_push;
  input logic pdu_valid;
  input logic pdu_drop;
  input logic ring_wr_en;

  logic [LEN_W-1:0] limit;

  assign limit = cfg_udp ? LIMIT_UDP : LIMIT_ETYPE;

  // the open frame keeps to the tunnel limits
  a_pdu_limit :
  assert property (@(posedge clk) disable iff (!rst_n) open |-> count >= 1 && count <= TUN_MAX_PDUS);

  a_payload_limit :
  assert property (@(posedge clk) disable iff (!rst_n) open |-> payload <= limit);

  // payload summed from the PDUs taken, one count byte and a header each
  logic [LEN_W-1:0] payload_ref;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      payload_ref <= '0;
    end else if (take) begin
      payload_ref <= (append ? payload_ref : LEN_W'(1)) + LEN_W'(PDU_HDR_BYTES) + LEN_W'(pdu_len);
    end
  end

  a_payload_sum :
  assert property (@(posedge clk) disable iff (!rst_n) open |-> payload == payload_ref);

  a_ring_range :
  assert property (@(posedge clk) disable iff (!rst_n) ring_used <= RING_DEPTH);

  // the open frame always has a closed-frame slot
  a_frame_slot :
  assert property (@(posedge clk) disable iff (!rst_n) tf_count + tf_push + open <= TF_DEPTH);

  a_drop_only_pdu :
  assert property (@(posedge clk) disable iff (!rst_n) pdu_drop |-> pdu_valid);

  // room under UDP kept beside the room under the EtherType
  a_room_udp :
  assert property (@(posedge clk) disable iff (!rst_n) room_udp == room_etype - UDP_BYTES);

  // every PDU is either written to the ring or dropped
  a_taken_written :
  assert property (@(posedge clk) disable iff (!rst_n) pdu_valid && !pdu_drop |=> ring_wr_en);

  a_no_stray_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(pdu_valid && !pdu_drop) |=> !ring_wr_en);

  // Flush timer against a plain subtraction. The timer sees the time and
  // the flush setting of two cycles back, and is used from the third cycle
  // of a frame on.
  logic [ELAPSED_W-1:0] first_ref;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_ref <= '0;
    end else if (take && !append) begin
      first_ref <= time_low;
    end
  end

  function automatic logic due(logic [ELAPSED_W-1:0] now, logic [ELAPSED_W-1:0] first,
                               logic [31:0] flush);
    logic [ELAPSED_W-1:0] elapsed;
    elapsed = now - first;
    return elapsed >= {1'b0, flush};
  endfunction

  a_flush_time :
  assert property (@(posedge clk) disable iff (!rst_n) open && age == 2'd2 |-> expired == due(
      $past(time_low, 2), first_ref, $past(cfg_flush_ns, 2)
  ));

endmodule

bind cvy_egr_pack cvy_egr_pack_chk #(
    .RING_DEPTH(RING_DEPTH),
    .TF_DEPTH(TF_DEPTH),
    .PDU_HDR_BYTES(PDU_HDR_BYTES)
) u_pack_chk (
    .clk(clk),
    .rst_n(rst_n),
    .time_low(time_ns[ELAPSED_W-1:0]),
    .cfg_flush_ns(cfg_flush_ns),
    .take(take),
    .append(append),
    .age(age),
    .expired(expired),
    .open(open),
    .count(count),
    .payload(payload),
    .cfg_udp(cfg_udp),
    .pdu_len(pdu_len),
    .ring_used(ring_used),
    .tf_count(tf_count),
    .tf_push(tf_push),
    .pdu_valid(pdu_valid),
    .pdu_drop(pdu_drop),
    .ring_wr_en(ring_wr_en),
    .room_etype(room_etype),
    .room_udp(room_udp)
);
