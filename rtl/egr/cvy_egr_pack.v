module cvy_egr_pack (
    clk,
    rst_n,
    time_ns,
    time_step,
    cfg_pack_en,
    cfg_flush_ns,
    cfg_udp,
    pdu_valid,
    pdu_handle,
    pdu_len,
    pdu_ide,
    pdu_id,
    pdu_drop,
    ring_wr_en,
    ring_wr_addr,
    ring_wr_data,
    ring_rd_ptr,
    tf_count,
    tf_push,
    tf_data,
    tok_valid,
    tok_room
);

  `include "cvy_defs.vh"

  parameter RING_DEPTH = 512;
  parameter TF_DEPTH = 32;
  parameter PDU_HDR_BYTES = 11;

  localparam RING_W = $clog2(RING_DEPTH);
  localparam TF_CNT_W = $clog2(TF_DEPTH) + 1;
  localparam PDU_LEN_W = 7;
  localparam COUNT_W = 6;
  localparam RING_DATA_W = CELL_IDX_W + PDU_LEN_W + 1 + CAN_ID_W;
  localparam TF_W = RING_W + COUNT_W + LEN_W + 1;
  localparam ELAPSED_W = 33;
  localparam IP_UDP_BYTES = 28;
  localparam [LEN_W-1:0] LIMIT_ETYPE = TUN_MAX_PAYLOAD;
  localparam [LEN_W-1:0] HDR_LEN = PDU_HDR_BYTES;
  localparam [LEN_W:0] ROOM_ETYPE = LIMIT_ETYPE - HDR_LEN;
  localparam [LEN_W:0] UDP_BYTES = IP_UDP_BYTES;
  localparam [LEN_W:0] FIRST_BYTES = HDR_LEN + 1;
  localparam [COUNT_W-1:0] MAX_PDUS = TUN_MAX_PDUS;
  localparam [RING_W:0] RING_FULL = RING_DEPTH;
  localparam [TF_CNT_W-1:0] TF_FULL = TF_DEPTH;

  input wire clk;
  input wire rst_n;
  input wire [TIME_W-1:0] time_ns;
  input wire time_step;
  input wire cfg_pack_en;
  input wire [31:0] cfg_flush_ns;
  input wire cfg_udp;
  input wire pdu_valid;
  input wire [CELL_IDX_W-1:0] pdu_handle;
  input wire [PDU_LEN_W-1:0] pdu_len;
  input wire pdu_ide;
  input wire [CAN_ID_W-1:0] pdu_id;
  output wire pdu_drop;
  output reg ring_wr_en;
  output reg [RING_W-1:0] ring_wr_addr;
  output reg [RING_DATA_W-1:0] ring_wr_data;
  input wire [RING_W:0] ring_rd_ptr;
  input wire [TF_CNT_W-1:0] tf_count;
  output reg tf_push;
  output wire [TF_W-1:0] tf_data;
  output wire tok_valid;
  input wire tok_room;

  // open frame
  reg open;
  reg [RING_W-1:0] start;
  reg [COUNT_W-1:0] count;
  reg [LEN_W:0] room_etype;
  reg [LEN_W:0] room_udp;
  reg [ELAPSED_W-1:0] first_time;
  reg [1:0] age;
  reg [RING_W:0] wr_ptr;

  // settings, taken a cycle late
  reg udp_s1;
  reg [31:0] flush_s1;

  // flush timer
  reg [ELAPSED_W-1:0] time_s1;
  reg start_s1;
  reg expired_s2;

  // closed frame, queued a cycle later
  reg [TF_W-2:0] closed_s1;

  wire [LEN_W-1:0] pdu_bytes;
  wire [LEN_W-1:0] payload;
  wire [LEN_W:0] pdu_bytes_ext;
  wire [LEN_W:0] pdu_len_ext;
  wire fits_etype;
  wire fits_udp;
  wire fits;
  wire full_now;
  wire close_any;
  wire expired;
  wire close;
  wire append;
  wire [RING_W:0] wr_ptr_next;
  wire [RING_W:0] ring_used;
  wire ring_room;
  wire [TF_CNT_W:0] tf_held;
  wire tf_room_open;
  wire tf_room_close;
  wire accept;
  wire take;
  wire [ELAPSED_W-1:0] first_inv;
  wire [ELAPSED_W-1:0] flush_inv;
  wire [ELAPSED_W-1:0] due_sum;
  wire [ELAPSED_W-1:0] due_carry;
  wire [ELAPSED_W-1:0] due_diff;
  wire unused_time;

  // a frame stays open far less than 2^33 ns, so the low bits give the age
  assign unused_time = ^time_ns[TIME_W-1:ELAPSED_W];

  assign pdu_bytes = HDR_LEN + {{(LEN_W - PDU_LEN_W) {1'b0}}, pdu_len};
  assign pdu_bytes_ext = {1'b0, pdu_bytes};
  assign pdu_len_ext = {{(LEN_W + 1 - PDU_LEN_W) {1'b0}}, pdu_len};

  // The room left for PDU data (limit - payload - header) is kept in place
  // of the payload, so a new PDU is fitted by a short compare. It goes
  // negative when not even a header fits. The room under UDP is kept as a
  // register of its own to keep its subtract off the admission path.
  assign payload = ROOM_ETYPE[LEN_W-1:0] - room_etype[LEN_W-1:0];
  assign fits_etype = !room_etype[LEN_W] && (pdu_len_ext <= room_etype);
  assign fits_udp = !room_udp[LEN_W] && (pdu_len_ext <= room_udp);
  assign fits = udp_s1 ? fits_udp : fits_etype;

  // no further PDU can join, so the frame goes now
  assign full_now = (count == MAX_PDUS) || (udp_s1 ? room_udp[LEN_W] : room_etype[LEN_W]);
  assign close_any = !cfg_pack_en || expired || time_step || full_now;

  // Only the sign of time - first - flush is formed, after one carry-save
  // step, because a 33-bit subtract and compare do not fit a stage. The
  // frame closes when the sign turns and the flush time is below 2^32 ns, so
  // the difference stays within 2^32 and the sign is exact. The first time
  // is taken a cycle after the first PDU, so a new frame ignores the result
  // for two cycles.
  assign first_inv = ~first_time;
  assign flush_inv = ~{1'b0, flush_s1};
  assign due_sum = time_s1 ^ first_inv ^ flush_inv;
  assign due_carry = {
    (time_s1[ELAPSED_W-2:0] & first_inv[ELAPSED_W-2:0]) |
        (time_s1[ELAPSED_W-2:0] & flush_inv[ELAPSED_W-2:0]) |
        (first_inv[ELAPSED_W-2:0] & flush_inv[ELAPSED_W-2:0]),
    1'b1
  };
  assign due_diff = due_sum + due_carry + 1'b1;
  assign expired = expired_s2 && (age == 2'd2);

  assign close = open && (close_any || (pdu_valid && !fits));
  assign append = pdu_valid && open && !close;

  // room in the ring and in the closed-frame queue
  assign wr_ptr_next = wr_ptr + 1'b1;
  assign ring_used = wr_ptr - ring_rd_ptr;
  assign ring_room = (ring_used != RING_FULL);
  assign tf_held = {1'b0, tf_count} + {{TF_CNT_W{1'b0}}, tf_push};
  assign tf_room_open = (tf_held < {1'b0, TF_FULL});
  assign tf_room_close = (tf_held + 1'b1 < {1'b0, TF_FULL});

  // Admission is written out per case, so the fit compare meets only the
  // last gates. An open frame that the PDU joins needs no queue room, one
  // that closes needs room for itself and the new frame.
  assign accept = ring_room && (open ? (tf_room_close || (!close_any && fits)) : tf_room_open);
  assign take = pdu_valid && accept;
  assign pdu_drop = pdu_valid && !accept;

  // a closed frame is queued whether or not its class has room
  assign tok_valid = tf_push;
  assign tf_data = {!tok_room, closed_s1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open <= 1'b0;
      start <= {RING_W{1'b0}};
      count <= {COUNT_W{1'b0}};
      room_etype <= ROOM_ETYPE;
      room_udp <= ROOM_ETYPE - UDP_BYTES;
      udp_s1 <= 1'b0;
      first_time <= {ELAPSED_W{1'b0}};
      age <= 2'd0;
      wr_ptr <= {(RING_W + 1) {1'b0}};
      time_s1 <= {ELAPSED_W{1'b0}};
      start_s1 <= 1'b0;
      flush_s1 <= 32'd0;
      expired_s2 <= 1'b0;
      ring_wr_en <= 1'b0;
      ring_wr_addr <= {RING_W{1'b0}};
      ring_wr_data <= {RING_DATA_W{1'b0}};
      tf_push <= 1'b0;
      closed_s1 <= {(TF_W - 1) {1'b0}};
    end else begin
      ring_wr_en <= take;
      if (take) begin
        wr_ptr <= wr_ptr_next;
      end

      // the ring takes these only with ring_wr_en, so they load every cycle
      ring_wr_addr <= wr_ptr[RING_W-1:0];
      ring_wr_data <= {pdu_id, pdu_ide, pdu_len, pdu_handle};

      tf_push <= close;
      if (close) begin
        closed_s1 <= {payload, count, start};
      end

      if (take && append) begin
        count <= count + 1'b1;
        room_etype <= room_etype - pdu_bytes_ext;
        room_udp <= room_udp - pdu_bytes_ext;
      end else if (take) begin
        open <= 1'b1;
        start <= wr_ptr[RING_W-1:0];
        count <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
        room_etype <= ROOM_ETYPE - FIRST_BYTES - pdu_len_ext;
        room_udp <= ROOM_ETYPE - UDP_BYTES - FIRST_BYTES - pdu_len_ext;
        age <= 2'd0;
      end else if (close) begin
        open <= 1'b0;
      end

      if (age != 2'd2) begin
        age <= age + 1'b1;
      end
      if (take && !append) begin
        age <= 2'd0;
      end

      time_s1  <= time_ns[ELAPSED_W-1:0];
      start_s1 <= take && !append;
      flush_s1 <= cfg_flush_ns;
      udp_s1   <= cfg_udp;
      if (start_s1) begin
        first_time <= time_s1;
      end
      expired_s2 <= !due_diff[ELAPSED_W-1];
    end
  end

endmodule
