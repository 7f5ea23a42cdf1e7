module cvy_ing_eth_parse (
    clk,
    rst_n,
    source,
    cfg_tun_etype,
    cfg_tun_udp_port,
    cfg_tun_etype_en,
    cfg_tun_udp_en,
    beat_valid_s1,
    beat_data_s1,
    beat_last_s1,
    beat_user_s1,
    beat_index_s1,
    beat_count_s1,
    beat_stamp_s1,
    beat_frac_s1,
    beat_valid_s4,
    beat_data_s4,
    beat_last_s4,
    beat_user_s4,
    beat_index_s4,
    beat_stamp_s4,
    beat_frac_s4,
    frame_len_s4,
    key_valid_s4,
    key_s4,
    tun_start_s4,
    tun_p0_s4,
    tun_hdr_s4,
    tun_udp_s4,
    csum_ok
);

  `include "cvy_defs.vh"

  localparam INDEX_W = 9;
  localparam POS_W = 11;
  localparam FLEN_W = 13;
  localparam ETYPE_IPV4 = 16'h0800;
  localparam TPID_C = 16'h8100;
  localparam TPID_S = 16'h88a8;
  localparam PROTO_UDP = 8'd17;
  localparam CSUM_W = 16;

  input wire clk;
  input wire rst_n;
  input wire [PORT_W-1:0] source;
  input wire [15:0] cfg_tun_etype;
  input wire [15:0] cfg_tun_udp_port;
  input wire cfg_tun_etype_en;
  input wire cfg_tun_udp_en;
  input wire beat_valid_s1;
  input wire [BEAT_W-1:0] beat_data_s1;
  input wire beat_last_s1;
  input wire beat_user_s1;
  input wire [INDEX_W-1:0] beat_index_s1;
  input wire [3:0] beat_count_s1;
  input wire [STAMP_W-1:0] beat_stamp_s1;
  input wire [FRAC_W-1:0] beat_frac_s1;
  output reg beat_valid_s4;
  output reg [BEAT_W-1:0] beat_data_s4;
  output reg beat_last_s4;
  output reg beat_user_s4;
  output reg [INDEX_W-1:0] beat_index_s4;
  output reg [STAMP_W-1:0] beat_stamp_s4;
  output reg [FRAC_W-1:0] beat_frac_s4;
  output reg [FLEN_W-1:0] frame_len_s4;
  output reg key_valid_s4;
  output reg [KEY_W-1:0] key_s4;
  output reg tun_start_s4;
  output reg [POS_W-1:0] tun_p0_s4;
  output reg [POS_W-1:0] tun_hdr_s4;
  output reg tun_udp_s4;
  output reg csum_ok;

  function [7:0] byte_of;
    input [BEAT_W-1:0] data;
    input [2:0] lane;
    begin
      byte_of = data[lane*8+:8];
    end
  endfunction

  function is_tpid;
    input [15:0] value;
    begin
      is_tpid = (value == TPID_C) || (value == TPID_S);
    end
  endfunction

  function at_beat;
    input [INDEX_W-1:0] index;
    input [POS_W-4:0] beat;
    begin
      at_beat = (index == {1'b0, beat});
    end
  endfunction

  // The header checksum is kept as two rows added with end-around carry,
  // which keeps the sum modulo 0xffff without a carry chain.
  function [CSUM_W-1:0] eac_sum;
    input [CSUM_W-1:0] a;
    input [CSUM_W-1:0] b;
    input [CSUM_W-1:0] c;
    begin
      eac_sum = a ^ b ^ c;
    end
  endfunction

  function [CSUM_W-1:0] eac_carry;
    input [CSUM_W-1:0] a;
    input [CSUM_W-1:0] b;
    input [CSUM_W-1:0] c;
    reg [CSUM_W-1:0] majority;
    begin
      majority  = (a & b) | (a & c) | (b & c);
      eac_carry = {majority[CSUM_W-2:0], majority[CSUM_W-1]};
    end
  endfunction

  // stage 1: layer 2 header at fixed offsets
  reg l2_done;
  reg l2_tag;
  reg [15:0] l2_etype;
  reg [VID_W-1:0] l2_vid;
  reg [POS_W-1:0] l2_l3;

  reg l2_done_n;
  reg l2_tag_n;
  reg [15:0] l2_etype_n;
  reg [VID_W-1:0] l2_vid_n;
  reg [POS_W-1:0] l2_l3_n;
  wire [15:0] word12;
  wire [VID_W-1:0] tag_vid;
  wire [15:0] word16;
  wire [15:0] word20;

  assign word12  = {byte_of(beat_data_s1, 3'd4), byte_of(beat_data_s1, 3'd5)};
  assign tag_vid = {beat_data_s1[6*8+:4], byte_of(beat_data_s1, 3'd7)};
  assign word16  = {byte_of(beat_data_s1, 3'd0), byte_of(beat_data_s1, 3'd1)};
  assign word20  = {byte_of(beat_data_s1, 3'd4), byte_of(beat_data_s1, 3'd5)};

  always @(*) begin
    l2_done_n = l2_done;
    l2_tag_n = l2_tag;
    l2_etype_n = l2_etype;
    l2_vid_n = l2_vid;
    l2_l3_n = l2_l3;
    if (beat_index_s1 == 9'd0) begin
      l2_done_n = 1'b0;
      l2_tag_n = 1'b0;
      l2_etype_n = 16'd0;
      l2_vid_n = {VID_W{1'b0}};
      l2_l3_n = 11'd14;
    end else if (beat_index_s1 == 9'd1) begin
      if (is_tpid(word12)) begin
        l2_tag_n = 1'b1;
        l2_vid_n = tag_vid;
      end else begin
        l2_etype_n = word12;
        l2_l3_n = 11'd14;
        l2_done_n = 1'b1;
      end
    end else if (beat_index_s1 == 9'd2 && l2_tag && !l2_done) begin
      l2_done_n = 1'b1;
      if (is_tpid(word16)) begin
        l2_etype_n = word20;
        l2_l3_n = 11'd22;
      end else begin
        l2_etype_n = word16;
        l2_l3_n = 11'd18;
      end
    end
  end

  reg beat_valid_s2;
  reg [BEAT_W-1:0] beat_data_s2;
  reg beat_last_s2;
  reg beat_user_s2;
  reg [INDEX_W-1:0] beat_index_s2;
  reg [3:0] beat_count_s2;
  reg [STAMP_W-1:0] beat_stamp_s2;
  reg [FRAC_W-1:0] beat_frac_s2;
  reg [FLEN_W-1:0] frame_len_s2;
  reg l2_done_s2;
  reg [15:0] etype_s2;
  reg [VID_W-1:0] vid_s2;
  reg [POS_W-1:0] l3_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l2_done <= 1'b0;
      l2_tag <= 1'b0;
      l2_etype <= 16'd0;
      l2_vid <= {VID_W{1'b0}};
      l2_l3 <= 11'd14;
      beat_valid_s2 <= 1'b0;
    end else begin
      if (beat_valid_s1) begin
        l2_done <= l2_done_n;
        l2_tag <= l2_tag_n;
        l2_etype <= l2_etype_n;
        l2_vid <= l2_vid_n;
        l2_l3 <= l2_l3_n;
      end
      beat_valid_s2 <= beat_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (beat_valid_s1) begin
      beat_data_s2 <= beat_data_s1;
      beat_last_s2 <= beat_last_s1;
      beat_user_s2 <= beat_user_s1;
      beat_index_s2 <= beat_index_s1;
      beat_count_s2 <= beat_count_s1;
      beat_stamp_s2 <= beat_stamp_s1;
      beat_frac_s2 <= beat_frac_s1;
      frame_len_s2 <= {1'b0, beat_index_s1, 3'b000} + {{(FLEN_W - 4) {1'b0}}, beat_count_s1};
      l2_done_s2 <= l2_done_n;
      etype_s2 <= l2_etype_n;
      vid_s2 <= l2_vid_n;
      l3_s2 <= l2_l3_n;
    end
  end

  // stage 2: IPv4 and UDP fields at positions that follow from the header
  reg ip_ver_seen;
  reg ip_ver_ok;
  reg [POS_W-1:0] ip_l4;
  reg ip_frag_seen;
  reg ip_frag_ok;
  reg ip_proto_seen;
  reg ip_proto_ok;
  reg [15:0] ip_port;
  reg ip_udp_seen;

  reg ip_ver_seen_n;
  reg ip_ver_ok_n;
  reg [POS_W-1:0] ip_l4_n;
  reg ip_frag_seen_n;
  reg ip_frag_ok_n;
  reg ip_proto_seen_n;
  reg ip_proto_ok_n;
  reg [15:0] ip_port_n;
  reg ip_udp_seen_n;
  reg [CSUM_W-1:0] csum_word[0:3];
  reg [POS_W-1:0] word_pos;

  wire is_ip_s2;
  wire [POS_W-1:0] pos_frag;
  wire [POS_W-1:0] pos_proto;
  wire [POS_W-1:0] pos_port;
  wire [POS_W-4:0] udp_end_beat;
  wire [2:0] udp_end_lane;
  wire [7:0] ver_byte;
  wire [13:0] frag_word;
  wire [7:0] proto_byte;
  wire [15:0] port_word;
  integer k;

  assign is_ip_s2 = l2_done_s2 && (etype_s2 == ETYPE_IPV4);
  assign pos_frag = l3_s2 + 11'd6;
  assign pos_proto = l3_s2 + 11'd9;
  assign pos_port = ip_l4 + 11'd2;
  assign udp_end_beat = ip_l4[POS_W-1:3] + {7'd0, (ip_l4[2:0] != 3'd0)};
  assign udp_end_lane = ip_l4[2:0] + 3'd7;
  assign ver_byte = byte_of(beat_data_s2, l3_s2[2:0]);
  assign frag_word = {
    beat_data_s2[pos_frag[2:0]*8+:6], byte_of(beat_data_s2, pos_frag[2:0] + 3'd1)
  };
  assign proto_byte = byte_of(beat_data_s2, pos_proto[2:0]);
  assign port_word = {
    byte_of(beat_data_s2, pos_port[2:0]), byte_of(beat_data_s2, pos_port[2:0] + 3'd1)
  };

  always @(*) begin
    ip_ver_seen_n = ip_ver_seen;
    ip_ver_ok_n = ip_ver_ok;
    ip_l4_n = ip_l4;
    ip_frag_seen_n = ip_frag_seen;
    ip_frag_ok_n = ip_frag_ok;
    ip_proto_seen_n = ip_proto_seen;
    ip_proto_ok_n = ip_proto_ok;
    ip_port_n = ip_port;
    ip_udp_seen_n = ip_udp_seen;
    if (beat_index_s2 == 9'd0) begin
      ip_ver_seen_n = 1'b0;
      ip_ver_ok_n = 1'b0;
      ip_l4_n = {POS_W{1'b0}};
      ip_frag_seen_n = 1'b0;
      ip_frag_ok_n = 1'b0;
      ip_proto_seen_n = 1'b0;
      ip_proto_ok_n = 1'b0;
      ip_port_n = 16'd0;
      ip_udp_seen_n = 1'b0;
    end else if (is_ip_s2) begin
      if (at_beat(beat_index_s2, l3_s2[POS_W-1:3])) begin
        ip_ver_seen_n = 1'b1;
        ip_ver_ok_n = (ver_byte[7:4] == 4'd4) && (ver_byte[3:0] >= 4'd5);
        ip_l4_n = l3_s2 + {5'd0, ver_byte[3:0], 2'b00};
      end
      if (at_beat(beat_index_s2, pos_frag[POS_W-1:3])) begin
        ip_frag_seen_n = 1'b1;
        ip_frag_ok_n   = (frag_word == 14'd0);
      end
      if (at_beat(beat_index_s2, pos_proto[POS_W-1:3])) begin
        ip_proto_seen_n = 1'b1;
        ip_proto_ok_n   = (proto_byte == PROTO_UDP);
      end
      if (ip_ver_seen && ip_ver_ok && at_beat(beat_index_s2, pos_port[POS_W-1:3])) begin
        ip_port_n = port_word;
      end
      if (ip_ver_seen && ip_ver_ok && at_beat(
              beat_index_s2, udp_end_beat
          ) && (!beat_last_s2 || (beat_count_s2 > {1'b0, udp_end_lane}))) begin
        ip_udp_seen_n = 1'b1;
      end
    end
  end

  // header words between the IPv4 header start and its end enter the checksum
  always @(*) begin
    for (k = 0; k < 4; k = k + 1) begin
      word_pos = {beat_index_s2[POS_W-4:0], k[1:0], 1'b0};
      csum_word[k] = {byte_of(beat_data_s2, {k[1:0], 1'b0}), byte_of(beat_data_s2, {k[1:0], 1'b1})};
      if (!is_ip_s2 || (word_pos < l3_s2) || (ip_ver_seen && (word_pos >= ip_l4))) begin
        csum_word[k] = {CSUM_W{1'b0}};
      end
    end
  end

  reg beat_valid_s3;
  reg [BEAT_W-1:0] beat_data_s3;
  reg beat_last_s3;
  reg beat_user_s3;
  reg [INDEX_W-1:0] beat_index_s3;
  reg [STAMP_W-1:0] beat_stamp_s3;
  reg [FRAC_W-1:0] beat_frac_s3;
  reg [FLEN_W-1:0] frame_len_s3;
  reg l2_done_s3;
  reg [15:0] etype_s3;
  reg [VID_W-1:0] vid_s3;
  reg [POS_W-1:0] l3_s3;
  reg ver_seen_s3;
  reg ver_ok_s3;
  reg [POS_W-1:0] l4_s3;
  reg frag_seen_s3;
  reg frag_ok_s3;
  reg proto_seen_s3;
  reg proto_ok_s3;
  reg [15:0] port_s3;
  reg udp_seen_s3;
  reg [CSUM_W-1:0] csum_word_s3[0:3];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ip_ver_seen <= 1'b0;
      ip_ver_ok <= 1'b0;
      ip_l4 <= {POS_W{1'b0}};
      ip_frag_seen <= 1'b0;
      ip_frag_ok <= 1'b0;
      ip_proto_seen <= 1'b0;
      ip_proto_ok <= 1'b0;
      ip_port <= 16'd0;
      ip_udp_seen <= 1'b0;
      beat_valid_s3 <= 1'b0;
    end else begin
      if (beat_valid_s2) begin
        ip_ver_seen <= ip_ver_seen_n;
        ip_ver_ok <= ip_ver_ok_n;
        ip_l4 <= ip_l4_n;
        ip_frag_seen <= ip_frag_seen_n;
        ip_frag_ok <= ip_frag_ok_n;
        ip_proto_seen <= ip_proto_seen_n;
        ip_proto_ok <= ip_proto_ok_n;
        ip_port <= ip_port_n;
        ip_udp_seen <= ip_udp_seen_n;
      end
      beat_valid_s3 <= beat_valid_s2;
    end
  end

  always @(posedge clk) begin
    if (beat_valid_s2) begin
      beat_data_s3 <= beat_data_s2;
      beat_last_s3 <= beat_last_s2;
      beat_user_s3 <= beat_user_s2;
      beat_index_s3 <= beat_index_s2;
      beat_stamp_s3 <= beat_stamp_s2;
      beat_frac_s3 <= beat_frac_s2;
      frame_len_s3 <= frame_len_s2;
      l2_done_s3 <= l2_done_s2;
      etype_s3 <= etype_s2;
      vid_s3 <= vid_s2;
      l3_s3 <= l3_s2;
      ver_seen_s3 <= ip_ver_seen_n;
      ver_ok_s3 <= ip_ver_ok_n;
      l4_s3 <= ip_l4_n;
      frag_seen_s3 <= ip_frag_seen_n;
      frag_ok_s3 <= ip_frag_ok_n;
      proto_seen_s3 <= ip_proto_seen_n;
      proto_ok_s3 <= ip_proto_ok_n;
      port_s3 <= ip_port_n;
      udp_seen_s3 <= ip_udp_seen_n;
      csum_word_s3[0] <= csum_word[0];
      csum_word_s3[1] <= csum_word[1];
      csum_word_s3[2] <= csum_word[2];
      csum_word_s3[3] <= csum_word[3];
    end
  end

  // stage 3: key type or tunnel, decided once per frame
  reg decided;

  wire decided_before;
  wire is_ip_s3;
  wire tun_etype;
  wire ip_reject;
  wire ip_udp;
  wire tun_udp;
  reg decide_key;
  reg decide_udp;
  reg decide_tun;
  reg decide_tun_udp;
  wire [KEY_W-1:0] key_eth;
  wire [KEY_W-1:0] key_udp;

  assign decided_before = decided && (beat_index_s3 != 9'd0);
  assign is_ip_s3 = l2_done_s3 && (etype_s3 == ETYPE_IPV4);
  assign tun_etype = l2_done_s3 && cfg_tun_etype_en && (etype_s3 == cfg_tun_etype);
  assign ip_reject = is_ip_s3 && ((ver_seen_s3 && !ver_ok_s3) || (frag_seen_s3 && !frag_ok_s3) ||
                                  (proto_seen_s3 && !proto_ok_s3));
  assign ip_udp = is_ip_s3 && ver_seen_s3 && ver_ok_s3 && frag_seen_s3 && frag_ok_s3 &&
      proto_seen_s3 && proto_ok_s3 && udp_seen_s3;
  assign tun_udp = ip_udp && cfg_tun_udp_en && (port_s3 == cfg_tun_udp_port);

  always @(*) begin
    decide_key = 1'b0;
    decide_udp = 1'b0;
    decide_tun = 1'b0;
    decide_tun_udp = 1'b0;
    if (beat_valid_s3 && !decided_before) begin
      if (tun_etype) begin
        decide_tun = 1'b1;
      end else if (l2_done_s3 && !is_ip_s3) begin
        decide_key = 1'b1;
      end else if (ip_reject) begin
        decide_key = 1'b1;
      end else if (tun_udp) begin
        decide_tun = 1'b1;
        decide_tun_udp = 1'b1;
      end else if (ip_udp) begin
        decide_key = 1'b1;
        decide_udp = 1'b1;
      end else if (beat_last_s3 && l2_done_s3) begin
        decide_key = 1'b1;
      end
    end
  end

  assign key_eth = {KEY_TYPE_ETH, source, 4'd0, 1'b0, 1'b0, vid_s3, etype_s3};
  assign key_udp = {KEY_TYPE_UDP, source, 4'd0, 1'b0, 1'b0, vid_s3, port_s3};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decided <= 1'b0;
      beat_valid_s4 <= 1'b0;
      key_valid_s4 <= 1'b0;
      tun_start_s4 <= 1'b0;
    end else begin
      if (beat_valid_s3) begin
        decided <= decided_before || decide_key || decide_tun;
      end
      beat_valid_s4 <= beat_valid_s3;
      key_valid_s4  <= decide_key;
      tun_start_s4  <= decide_tun;
    end
  end

  wire [CSUM_W-1:0] part_half_s3;
  wire [CSUM_W-1:0] part_carry_s3;
  wire [CSUM_W-1:0] csum_half_s3;
  wire [CSUM_W-1:0] csum_carry_s3;
  reg [CSUM_W-1:0] csum_half_s4;
  reg [CSUM_W-1:0] csum_carry_s4;
  reg csum_first_s4;

  // four words to two rows
  assign part_half_s3  = eac_sum(csum_word_s3[0], csum_word_s3[1], csum_word_s3[2]);
  assign part_carry_s3 = eac_carry(csum_word_s3[0], csum_word_s3[1], csum_word_s3[2]);
  assign csum_half_s3  = eac_sum(part_half_s3, part_carry_s3, csum_word_s3[3]);
  assign csum_carry_s3 = eac_carry(part_half_s3, part_carry_s3, csum_word_s3[3]);

  always @(posedge clk) begin
    if (beat_valid_s3) begin
      beat_data_s4 <= beat_data_s3;
      beat_last_s4 <= beat_last_s3;
      beat_user_s4 <= beat_user_s3;
      beat_index_s4 <= beat_index_s3;
      beat_stamp_s4 <= beat_stamp_s3;
      beat_frac_s4 <= beat_frac_s3;
      frame_len_s4 <= frame_len_s3;
      key_s4 <= decide_udp ? key_udp : key_eth;
      tun_p0_s4 <= decide_tun_udp ? (l4_s3 + 11'd8) : l3_s3;
      tun_hdr_s4 <= decide_tun_udp ? (l4_s3 + 11'd8 + TUN_PDU_HDR[POS_W-1:0]) :
          (l3_s3 + TUN_PDU_HDR[POS_W-1:0]);
      tun_udp_s4 <= decide_tun_udp;
      csum_half_s4 <= csum_half_s3;
      csum_carry_s4 <= csum_carry_s3;
      csum_first_s4 <= (beat_index_s3 == 9'd0);
    end
  end

  // IPv4 header checksum. The two rows sum to 0xffff or 0x1fffe exactly
  // when the ones' complement sum is 0xffff, and never reach zero together
  // unless every word was zero.
  reg  [CSUM_W-1:0] csum_acc_half;
  reg  [CSUM_W-1:0] csum_acc_carry;
  wire [CSUM_W-1:0] acc_half;
  wire [CSUM_W-1:0] acc_carry;
  wire [CSUM_W-1:0] mix_half;
  wire [CSUM_W-1:0] mix_carry;

  assign acc_half  = csum_first_s4 ? {CSUM_W{1'b0}} : csum_acc_half;
  assign acc_carry = csum_first_s4 ? {CSUM_W{1'b0}} : csum_acc_carry;
  assign mix_half  = eac_sum(acc_half, acc_carry, csum_half_s4);
  assign mix_carry = eac_carry(acc_half, acc_carry, csum_half_s4);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csum_acc_half <= {CSUM_W{1'b0}};
      csum_acc_carry <= {CSUM_W{1'b0}};
      csum_ok <= 1'b0;
    end else begin
      if (beat_valid_s4) begin
        csum_acc_half  <= eac_sum(mix_half, mix_carry, csum_carry_s4);
        csum_acc_carry <= eac_carry(mix_half, mix_carry, csum_carry_s4);
      end
      csum_ok <= (csum_acc_half == ~csum_acc_carry) ||
          ((csum_acc_half & csum_acc_carry) == {CSUM_W{1'b1}});
    end
  end

endmodule
