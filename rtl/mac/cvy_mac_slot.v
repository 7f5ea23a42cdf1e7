module cvy_mac_slot (
    clk,
    rst_n,
    op_s1,
    lane_s1,
    block_s1,
    last_s1,
    info_tag_s2,
    info_replay_s2,
    info_reason_s2,
    info_data_id_s2,
    info_payload_len_s2,
    info_mac_pos_s2,
    info_mac_len_s2,
    info_complete_s2,
    data_s2,
    fresh_rd_lane_s5,
    fresh_s6,
    ref_s6,
    window_ok_s6,
    key_rd_lane_s6,
    lane_key_s7,
    load_key,
    chain_valid,
    chain_block,
    aes_in_valid,
    aes_in_state,
    aes_in_key,
    aes_in_tag,
    res_wr_en,
    res_wr_lane,
    res_wr_data,
    res_rd_lane
);

  `include "cvy_defs.vh"

  localparam BLOCK_W = 128;
  localparam NUM_LANE = 20;
  localparam LANE_W = 5;
  localparam LANE_SPAN = 1 << LANE_W;
  localparam BLK_IDX_W = 3;
  localparam OP_W = 2;
  localparam OP_IDLE = 2'd0;
  localparam OP_BLOCK = 2'd1;
  localparam OP_ERROR = 2'd2;
  localparam OP_LOAD = 2'd3;
  localparam POS_W = 6;
  localparam AES_TAG_W = LANE_W + 2;
  localparam RES_W = TAG_W + 1 + REASON_W + MAC_LEN_W + BLOCK_W + 2 * FRESH_W + 1;
  localparam NUM_BYTES = BLOCK_W / 8;

  input wire clk;
  input wire rst_n;
  input wire [OP_W-1:0] op_s1;
  input wire [LANE_W-1:0] lane_s1;
  input wire [BLK_IDX_W-1:0] block_s1;
  input wire last_s1;
  input wire [TAG_W-1:0] info_tag_s2;
  input wire info_replay_s2;
  input wire [REASON_W-1:0] info_reason_s2;
  input wire [DATA_ID_W-1:0] info_data_id_s2;
  input wire [POS_W-1:0] info_payload_len_s2;
  input wire [POS_W-1:0] info_mac_pos_s2;
  input wire [MAC_LEN_W-1:0] info_mac_len_s2;
  input wire info_complete_s2;
  input wire [2*CELL_W-1:0] data_s2;
  output wire [LANE_W-1:0] fresh_rd_lane_s5;
  input wire [FRESH_W-1:0] fresh_s6;
  input wire [FRESH_W-1:0] ref_s6;
  input wire window_ok_s6;
  output wire [LANE_W-1:0] key_rd_lane_s6;
  input wire [2*BLOCK_W-1:0] lane_key_s7;
  input wire [BLOCK_W-1:0] load_key;
  input wire chain_valid;
  input wire [BLOCK_W-1:0] chain_block;
  output wire aes_in_valid;
  output wire [BLOCK_W-1:0] aes_in_state;
  output wire [BLOCK_W-1:0] aes_in_key;
  output wire [AES_TAG_W-1:0] aes_in_tag;
  output wire res_wr_en;
  output wire [LANE_W-1:0] res_wr_lane;
  output wire [RES_W-1:0] res_wr_data;
  output wire [LANE_W-1:0] res_rd_lane;

  function [BLOCK_W-1:0] double;
    input [BLOCK_W-1:0] value;
    begin
      double = {value[BLOCK_W-2:0], 1'b0} ^ (value[BLOCK_W-1] ? 128'h87 : 128'h0);
    end
  endfunction

  // control, stage by stage
  reg [OP_W-1:0] op_s2;
  reg [OP_W-1:0] op_s3;
  reg [OP_W-1:0] op_s4;
  reg [OP_W-1:0] op_s5;
  reg [OP_W-1:0] op_s6;
  reg [OP_W-1:0] op_s7;
  reg [OP_W-1:0] op_s8;

  reg [LANE_W-1:0] lane_s2;
  reg [LANE_W-1:0] lane_s3;
  reg [LANE_W-1:0] lane_s4;
  reg [LANE_W-1:0] lane_s5;
  reg [LANE_W-1:0] lane_s6;
  reg [LANE_W-1:0] lane_s7;
  reg [LANE_W-1:0] lane_s8;

  reg [BLK_IDX_W-1:0] block_s2;
  reg [BLK_IDX_W-1:0] block_s3;
  reg [BLK_IDX_W-1:0] block_s4;
  reg [BLK_IDX_W-1:0] block_s5;
  reg [BLK_IDX_W-1:0] block_s6;
  reg [BLK_IDX_W-1:0] block_s7;

  reg last_s2;
  reg last_s3;
  reg last_s4;
  reg last_s5;
  reg last_s6;
  reg last_s7;
  reg last_s8;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_s2   <= OP_IDLE;
      op_s3   <= OP_IDLE;
      op_s4   <= OP_IDLE;
      op_s5   <= OP_IDLE;
      op_s6   <= OP_IDLE;
      op_s7   <= OP_IDLE;
      op_s8   <= OP_IDLE;
      lane_s2 <= {LANE_W{1'b0}};
      lane_s3 <= {LANE_W{1'b0}};
      lane_s4 <= {LANE_W{1'b0}};
      lane_s5 <= {LANE_W{1'b0}};
      lane_s6 <= {LANE_W{1'b0}};
      lane_s7 <= {LANE_W{1'b0}};
      lane_s8 <= {LANE_W{1'b0}};
    end else begin
      op_s2   <= op_s1;
      op_s3   <= op_s2;
      op_s4   <= op_s3;
      op_s5   <= op_s4;
      op_s6   <= op_s5;
      op_s7   <= op_s6;
      op_s8   <= op_s7;
      lane_s2 <= lane_s1;
      lane_s3 <= lane_s2;
      lane_s4 <= lane_s3;
      lane_s5 <= lane_s4;
      lane_s6 <= lane_s5;
      lane_s7 <= lane_s6;
      lane_s8 <= lane_s7;
    end
  end

  always @(posedge clk) begin
    block_s2 <= block_s1;
    block_s3 <= block_s2;
    block_s4 <= block_s3;
    block_s5 <= block_s4;
    block_s6 <= block_s5;
    block_s7 <= block_s6;
    last_s2  <= last_s1;
    last_s3  <= last_s2;
    last_s4  <= last_s3;
    last_s5  <= last_s4;
    last_s6  <= last_s5;
    last_s7  <= last_s6;
    last_s8  <= last_s7;
  end

  // profile, carried along
  reg [TAG_W-1:0] tag_s3;
  reg [TAG_W-1:0] tag_s4;
  reg [TAG_W-1:0] tag_s5;
  reg [TAG_W-1:0] tag_s6;
  reg [TAG_W-1:0] tag_s7;
  reg [TAG_W-1:0] tag_s8;
  reg replay_s3;
  reg replay_s4;
  reg replay_s5;
  reg replay_s6;
  reg replay_s7;
  reg replay_s8;
  reg [REASON_W-1:0] reason_s3;
  reg [REASON_W-1:0] reason_s4;
  reg [REASON_W-1:0] reason_s5;
  reg [REASON_W-1:0] reason_s6;
  reg [REASON_W-1:0] reason_s7;
  reg [REASON_W-1:0] reason_s8;
  reg [MAC_LEN_W-1:0] mac_len_s3;
  reg [MAC_LEN_W-1:0] mac_len_s4;
  reg [MAC_LEN_W-1:0] mac_len_s5;
  reg [MAC_LEN_W-1:0] mac_len_s6;
  reg [MAC_LEN_W-1:0] mac_len_s7;
  reg [MAC_LEN_W-1:0] mac_len_s8;
  reg [FRESH_W-1:0] ref_s7;
  reg [FRESH_W-1:0] ref_s8;
  reg complete_s3;
  reg complete_s4;
  reg complete_s5;
  reg complete_s6;
  reg complete_s7;
  reg [POS_W-1:0] payload_len_s3;
  reg [3:0] payload_len_s4;
  reg [3:0] payload_len_s5;
  reg [3:0] payload_len_s6;
  reg [BLOCK_W-1:0] mac_bytes_s3;
  reg [BLOCK_W-1:0] mac_bytes_s4;
  reg [BLOCK_W-1:0] mac_bytes_s5;
  reg [BLOCK_W-1:0] mac_bytes_s6;
  reg [BLOCK_W-1:0] mac_bytes_s7;
  reg [BLOCK_W-1:0] mac_bytes_s8;
  reg [BLOCK_W-1:0] chunk_s3;
  reg [BLOCK_W-1:0] chunk_s4;
  reg [BLOCK_W-1:0] chunk_s5;
  reg [BLOCK_W-1:0] chunk_s6;
  reg [BLOCK_W-1:0] chunk_s7;

  always @(posedge clk) begin
    tag_s3         <= info_tag_s2;
    tag_s4         <= tag_s3;
    tag_s5         <= tag_s4;
    tag_s6         <= tag_s5;
    tag_s7         <= tag_s6;
    tag_s8         <= tag_s7;
    replay_s3      <= info_replay_s2;
    replay_s4      <= replay_s3;
    replay_s5      <= replay_s4;
    replay_s6      <= replay_s5;
    replay_s7      <= replay_s6;
    replay_s8      <= replay_s7;
    reason_s3      <= info_reason_s2;
    reason_s4      <= reason_s3;
    reason_s5      <= reason_s4;
    reason_s6      <= reason_s5;
    reason_s7      <= reason_s6;
    reason_s8      <= reason_s7;
    mac_len_s3     <= info_mac_len_s2;
    mac_len_s4     <= mac_len_s3;
    mac_len_s5     <= mac_len_s4;
    mac_len_s6     <= mac_len_s5;
    mac_len_s7     <= mac_len_s6;
    mac_len_s8     <= mac_len_s7;
    complete_s3    <= info_complete_s2;
    complete_s4    <= complete_s3;
    complete_s5    <= complete_s4;
    complete_s6    <= complete_s5;
    complete_s7    <= complete_s6;
    payload_len_s3 <= info_payload_len_s2;
    payload_len_s4 <= payload_len_s3[3:0];
    payload_len_s5 <= payload_len_s4;
    payload_len_s6 <= payload_len_s5;
    mac_bytes_s4   <= mac_bytes_s3;
    mac_bytes_s5   <= mac_bytes_s4;
    mac_bytes_s6   <= mac_bytes_s5;
    mac_bytes_s7   <= mac_bytes_s6;
    mac_bytes_s8   <= mac_bytes_s7;
    chunk_s4       <= chunk_s3;
    chunk_s5       <= chunk_s4;
    chunk_s6       <= chunk_s5;
    chunk_s7       <= chunk_s6;
  end

  // s2: byte windows out of the two cells
  // byte j of a window sits at bits [8j +: 8]
  wire [2*CELL_W+BLOCK_W-1:0] data_ext_s2;
  wire [8*BLOCK_W-1:0] message_s2;

  assign data_ext_s2 = {{BLOCK_W{1'b0}}, data_s2};
  assign message_s2 = {
    {(8 * BLOCK_W - 2 * CELL_W - DATA_ID_W) {1'b0}},
    data_s2,
    info_data_id_s2[7:0],
    info_data_id_s2[15:8]
  };

  always @(posedge clk) begin
    mac_bytes_s3 <= data_ext_s2[{1'b0, info_mac_pos_s2, 3'b000}+:BLOCK_W];
    chunk_s3     <= message_s2[{block_s2, 7'b0000000}+:BLOCK_W];
  end

  // s3: which block bytes are payload, freshness tail or zero
  wire [POS_W:0] tail_start_s3;
  wire [POS_W:0] zero_start_s3;
  reg [15:0] payload_byte_s4;
  reg [15:0] zero_byte_s4;
  reg [15:0] payload_byte_s5;
  reg [15:0] zero_byte_s5;
  reg [15:0] payload_byte_s6;
  reg [15:0] zero_byte_s6;

  assign tail_start_s3 = {1'b0, payload_len_s3} + 7'd2;
  assign zero_start_s3 = {1'b0, payload_len_s3} + 7'd18;

  genvar b;

  generate
    for (b = 0; b < 16; b = b + 1) begin : g_byte_class
      wire [POS_W:0] position;

      assign position = {block_s3, 4'b0000} + b;

      always @(posedge clk) begin
        payload_byte_s4[b] <= (position < tail_start_s3);
        zero_byte_s4[b]    <= (position >= zero_start_s3);
      end
    end
  endgenerate

  always @(posedge clk) begin
    payload_byte_s5 <= payload_byte_s4;
    zero_byte_s5    <= zero_byte_s4;
    payload_byte_s6 <= payload_byte_s5;
    zero_byte_s6    <= zero_byte_s5;
  end

  // s6: the lane's full freshness value, placed after the payload
  wire [BLOCK_W-1:0] tail_s6;
  wire [3:0] tail_offset_s6;
  wire [4:0] tail_rotate_s6;
  wire [3*BLOCK_W-1:0] tail_twice_s6;
  reg [FRESH_W-1:0] fresh_s7;
  reg window_ok_s7;
  reg [BLOCK_W-1:0] tail_s7;
  reg [15:0] payload_byte_s7;
  reg [15:0] zero_byte_s7;

  assign fresh_rd_lane_s5 = lane_s5;

  // freshness bytes most significant first, then the padding marker
  assign tail_s6 = {
    56'd0,
    8'h80,
    fresh_s6[7:0],
    fresh_s6[15:8],
    fresh_s6[23:16],
    fresh_s6[31:24],
    fresh_s6[39:32],
    fresh_s6[47:40],
    fresh_s6[55:48],
    fresh_s6[63:56]
  };
  assign tail_offset_s6 = payload_len_s6 + 4'd2;
  assign tail_rotate_s6 = 5'd16 - {1'b0, tail_offset_s6};
  assign tail_twice_s6 = {{BLOCK_W{1'b0}}, tail_s6, tail_s6};
  assign key_rd_lane_s6 = lane_s6;

  always @(posedge clk) begin
    fresh_s7        <= fresh_s6;
    ref_s7          <= ref_s6;
    window_ok_s7    <= window_ok_s6;
    tail_s7         <= tail_twice_s6[{1'b0, tail_rotate_s6, 3'b000}+:BLOCK_W];
    payload_byte_s7 <= payload_byte_s6;
    zero_byte_s7    <= zero_byte_s6;
  end

  // s7: message block with the last-block subkey and the first round key
  wire [BLOCK_W-1:0] merged_s7;
  wire [BLOCK_W-1:0] subkey1_s7;
  wire [BLOCK_W-1:0] subkey_s7;
  wire [BLOCK_W-1:0] key_s7;
  wire [BLOCK_W-1:0] text_s7;
  wire chain_s7;
  wire [BLOCK_W-1:0] parked_block_s7;
  reg parked_s7;
  reg [NUM_LANE-1:0] parked;
  wire [LANE_SPAN-1:0] parked_span;
  wire park_s8;
  reg [BLOCK_W-1:0] state_s8;
  reg [BLOCK_W-1:0] key_s8;
  // One chain enable for each byte. The copies carry keep, or synthesis
  // joins them into one register that drives all 128 bits.
  (* keep *) reg [NUM_BYTES-1:0] chain_s8;
  reg window_ok_s8;
  reg [FRESH_W-1:0] fresh_s8;

  generate
    for (b = 0; b < 16; b = b + 1) begin : g_merge
      // block byte b is the most significant byte minus b
      assign merged_s7[BLOCK_W-1-8*b-:8] = payload_byte_s7[b] ? chunk_s7[8*b+:8] :
          zero_byte_s7[b] ? 8'h00 : tail_s7[8*b+:8];
    end
  endgenerate

  assign chain_s7 = (op_s7 == OP_BLOCK) & (block_s7 != {BLK_IDX_W{1'b0}});
  assign subkey1_s7 = lane_key_s7[BLOCK_W-1:0];
  assign subkey_s7 = complete_s7 ? subkey1_s7 : double(subkey1_s7);
  assign key_s7 = (op_s7 == OP_LOAD) ? load_key : lane_key_s7[2*BLOCK_W-1:BLOCK_W];

  // a parked chain value is added here, a cycle early
  assign text_s7 = merged_s7 ^ (last_s7 ? subkey_s7 : {BLOCK_W{1'b0}}) ^
      ((chain_s7 & parked_s7) ? parked_block_s7 : {BLOCK_W{1'b0}});

  // The first sub bytes of the cipher see these registers and the chain
  // value alone, so the operation and the key stay off that input.
  always @(posedge clk) begin
    state_s8     <= (op_s7 == OP_BLOCK) ? (text_s7 ^ key_s7) : key_s7;
    key_s8       <= key_s7;
    chain_s8     <= {NUM_BYTES{chain_s7 & ~parked_s7}};
    window_ok_s8 <= window_ok_s7;
    fresh_s8     <= fresh_s7;
    ref_s8       <= ref_s7;
  end

  // s8: issue, chained on the lane's previous result
  // A lane that does not issue in the turn its result returns, because a
  // key load took the slot or its next block is not ready, parks the
  // result until its next block.
  assign park_s8 = chain_valid & (op_s8 != OP_BLOCK);

  cvy_ram_tp #(
      .DEPTH(NUM_LANE),
      .WIDTH(BLOCK_W)
  ) u_park (
      .clk(clk),
      .rd_en(1'b1),
      .rd_addr(lane_s6),
      .rd_data(parked_block_s7),
      .wr_en(park_s8),
      .wr_addr(lane_s8),
      .wr_data(chain_block)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parked <= {NUM_LANE{1'b0}};
    end else begin
      if (park_s8) begin
        parked[lane_s8] <= 1'b1;
      end
      if (op_s8 == OP_BLOCK) begin
        parked[lane_s8] <= 1'b0;
      end
    end
  end

  assign parked_span = {{(LANE_SPAN - NUM_LANE) {1'b0}}, parked};

  always @(posedge clk) begin
    parked_s7 <= parked_span[lane_s6];
  end

  generate
    for (b = 0; b < NUM_BYTES; b = b + 1) begin : g_chain
      assign aes_in_state[8*b+:8] = state_s8[8*b+:8] ^ (chain_s8[b] ? chain_block[8*b+:8] : 8'h00);
    end
  endgenerate

  assign aes_in_valid = (op_s8 != OP_IDLE);
  assign aes_in_key = key_s8;
  assign aes_in_tag = {
    op_s8 == OP_LOAD, ((op_s8 == OP_BLOCK) & last_s8) | (op_s8 == OP_ERROR), lane_s8
  };

  assign res_wr_en = (op_s8 == OP_ERROR) | ((op_s8 == OP_BLOCK) & last_s8);
  assign res_wr_lane = lane_s8;
  assign res_rd_lane = lane_s7;
  assign res_wr_data = {
    tag_s8, replay_s8, reason_s8, mac_len_s8, mac_bytes_s8, fresh_s8, ref_s8, window_ok_s8
  };

endmodule
