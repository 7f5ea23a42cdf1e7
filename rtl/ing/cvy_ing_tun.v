module cvy_ing_tun (
    clk,
    rst_n,
    source,
    csum_ok,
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
    beat_valid_s6,
    beat_data_s6,
    beat_last_s6,
    beat_user_s6,
    beat_index_s6,
    beat_stamp_s6,
    beat_frac_s6,
    frame_len_s6,
    key_valid_s6,
    key_s6,
    tun_start_s6,
    tun_active_s6,
    tun_fail_s6,
    tun_tried_s6,
    pdu_key_valid_s6,
    pdu_key_s6,
    pdu_flags_s6,
    pdu_stamp_s6,
    pdu_len_s6,
    pdu_data_s6,
    pdu_enable_s6,
    pdu_shift_s6,
    pdu_word_s6,
    pdu_cell0_full_s6,
    pdu_cell0_last_s6,
    pdu_cell1_last_s6,
    pdu_close_s6,
    pdu_trunc_s6
);

  `include "cvy_defs.vh"

  localparam INDEX_W = 9;
  localparam POS_W = 11;
  localparam FLEN_W = 13;
  localparam WIN_W = 4 * BEAT_W;
  localparam LEFT_W = 6;
  localparam PLEN_W = 7;
  localparam [31:0] LAST_PARSED_FULL = MAX_FRAME / 8 - 1;
  localparam [INDEX_W-1:0] LAST_PARSED_BEAT = LAST_PARSED_FULL[INDEX_W-1:0];
  localparam [1:0] PH_COUNT = 2'd0;
  localparam [1:0] PH_HDR = 2'd1;
  localparam [1:0] PH_DONE = 2'd2;
  localparam HDR_FIRST = 2 * KEEP_W + 1 - TUN_PDU_HDR;

  input wire clk;
  input wire rst_n;
  input wire [PORT_W-1:0] source;
  input wire csum_ok;
  input wire beat_valid_s4;
  input wire [BEAT_W-1:0] beat_data_s4;
  input wire beat_last_s4;
  input wire beat_user_s4;
  input wire [INDEX_W-1:0] beat_index_s4;
  input wire [STAMP_W-1:0] beat_stamp_s4;
  input wire [FRAC_W-1:0] beat_frac_s4;
  input wire [FLEN_W-1:0] frame_len_s4;
  input wire key_valid_s4;
  input wire [KEY_W-1:0] key_s4;
  input wire tun_start_s4;
  input wire [POS_W-1:0] tun_p0_s4;
  input wire [POS_W-1:0] tun_hdr_s4;
  input wire tun_udp_s4;
  output reg beat_valid_s6;
  output reg [BEAT_W-1:0] beat_data_s6;
  output reg beat_last_s6;
  output reg beat_user_s6;
  output reg [INDEX_W-1:0] beat_index_s6;
  output reg [STAMP_W-1:0] beat_stamp_s6;
  output reg [FRAC_W-1:0] beat_frac_s6;
  output reg [FLEN_W-1:0] frame_len_s6;
  output reg key_valid_s6;
  output reg [KEY_W-1:0] key_s6;
  output reg tun_start_s6;
  output reg tun_active_s6;
  output reg tun_fail_s6;
  output reg tun_tried_s6;
  output reg pdu_key_valid_s6;
  output reg [KEY_W-1:0] pdu_key_s6;
  output reg [2:0] pdu_flags_s6;
  output reg [31:0] pdu_stamp_s6;
  output reg [PLEN_W-1:0] pdu_len_s6;
  output reg [BEAT_W-1:0] pdu_data_s6;
  output reg [KEEP_W-1:0] pdu_enable_s6;
  output reg [2:0] pdu_shift_s6;
  output reg [3:0] pdu_word_s6;
  output reg pdu_cell0_full_s6;
  output reg pdu_cell0_last_s6;
  output reg pdu_cell1_last_s6;
  output reg pdu_close_s6;
  output reg pdu_trunc_s6;

  function [7:0] byte_of;
    input [BEAT_W-1:0] data;
    input [2:0] lane;
    begin
      byte_of = data[lane*8+:8];
    end
  endfunction

  function length_ok;
    input [7:0] length;
    input fdf;
    begin
      case (length)
        8'd0, 8'd1, 8'd2, 8'd3, 8'd4, 8'd5, 8'd6, 8'd7, 8'd8: length_ok = 1'b1;
        8'd12, 8'd16, 8'd20, 8'd24, 8'd32, 8'd48, 8'd64: length_ok = fdf;
        default: length_ok = 1'b0;
      endcase
    end
  endfunction

  // stage 4: count byte and PDU headers
  reg t_active;
  reg t_udp;
  reg [POS_W-1:0] t_p0;
  reg [POS_W-1:0] t_p0_hdr;
  reg [1:0] t_phase;
  reg [POS_W-1:0] t_hdr_base;
  reg [POS_W-1:0] t_hdr_sum;
  reg t_hdr_new;
  wire [POS_W-1:0] t_hdr_last;
  reg [LEFT_W-1:0] t_left;
  reg t_fail;
  reg t_tried;
  reg t_open;
  reg [POS_W-1:0] t_first;
  reg [POS_W-1:0] t_last;
  reg [PLEN_W-1:0] t_len;
  reg t_data;
  reg [BEAT_W-1:0] win1;
  reg [BEAT_W-1:0] win2;
  reg [BEAT_W-1:0] win3;

  wire first_beat;
  wire active;
  wire udp;
  wire [POS_W-1:0] p0;
  wire [POS_W-1:0] p0_hdr;
  wire [1:0] phase;
  wire [3:0] lanes;
  wire count_at_start;
  wire count_at_state;
  wire count_hit;
  wire [7:0] count_byte;
  wire [7:0] count_byte_start;
  wire [7:0] count_byte_state;
  wire count_ok;
  wire hdr_at_sum;
  wire hdr_at_base;
  wire hdr_hit;
  wire [WIN_W-1:0] window;
  wire [2:0] hdr_lane;
  wire [7:0] hdr_len;
  reg [KEEP_W-1:0] lane_ok;
  wire hdr_ok;
  integer end_lane;
  reg [1:0] phase_n;
  wire [POS_W-1:0] hdr_sum;
  reg [POS_W-1:0] hdr_base_n;
  reg [LEFT_W-1:0] left_n;
  reg fail_n;
  reg tried_n;
  reg open_n;
  reg [POS_W-1:0] first_n;
  reg [POS_W-1:0] last_n;
  reg [PLEN_W-1:0] len_n;
  reg data_n;
  reg pdu_accept;
  reg pdu_zero;
  wire [POS_W-1:0] hdr_next;
  wire [3:0] hdr_room;
  wire hdr_ends_here;
  wire hdr_past_end;
  wire t_ends_here;
  wire t_past_end;
  reg ends_here;
  reg past_end;
  wire trunc;
  wire frame_fail;

  assign first_beat = (beat_index_s4 == {INDEX_W{1'b0}});
  assign active = (t_active && !first_beat) || tun_start_s4;
  assign udp = tun_start_s4 ? tun_udp_s4 : t_udp;
  assign p0 = tun_start_s4 ? tun_p0_s4 : t_p0;
  assign p0_hdr = tun_start_s4 ? tun_hdr_s4 : t_p0_hdr;
  assign phase = first_beat ? PH_COUNT : t_phase;

  // A field past the end of the last beat is never read. A field in this
  // beat lies before the frame end when its lane is below the bytes of the
  // beat, which the frame length gives without a wide compare.
  assign lanes = frame_len_s4[3:0] - {beat_index_s4[0], 3'b000};

  // The count is looked for at both of its candidate positions, and the
  // start of the tunnel picks a result, which keeps tun_start_s4 off the
  // compares and the byte select.
  assign count_at_start = (beat_index_s4 == {1'b0, tun_p0_s4[POS_W-1:3]}) &&
      (!beat_last_s4 || ({1'b0, tun_p0_s4[2:0]} < lanes));
  assign count_at_state = t_active && !first_beat && (beat_index_s4 == {1'b0, t_p0[POS_W-1:3]}) &&
      (!beat_last_s4 || ({1'b0, t_p0[2:0]} < lanes));
  assign count_hit = (phase == PH_COUNT) && (tun_start_s4 ? count_at_start : count_at_state);
  assign count_byte_start = byte_of(beat_data_s4, tun_p0_s4[2:0]);
  assign count_byte_state = byte_of(beat_data_s4, t_p0[2:0]);
  assign count_byte = tun_start_s4 ? count_byte_start : count_byte_state;
  assign count_ok = (count_byte != 8'd0) && (count_byte <= TUN_MAX_PDUS);

  // the last header byte sits in this beat, its first up to two beats back
  // The end of the next header is kept as its two candidates and a flag, so
  // the sum is registered straight from its adder and the header decision
  // selects between registers only in the next beat. The length and the
  // next sum read each candidate before the flag selects.
  assign t_hdr_last = t_hdr_new ? t_hdr_sum : t_hdr_base;

  assign hdr_at_sum = (beat_index_s4 == {1'b0, t_hdr_sum[POS_W-1:3]}) &&
      (!beat_last_s4 || ({1'b0, t_hdr_sum[2:0]} < lanes));
  assign hdr_at_base = (beat_index_s4 == {1'b0, t_hdr_base[POS_W-1:3]}) &&
      (!beat_last_s4 || ({1'b0, t_hdr_base[2:0]} < lanes));
  assign hdr_hit = active && (phase == PH_HDR) && (beat_index_s4 <= LAST_PARSED_BEAT) &&
      (t_hdr_new ? hdr_at_sum : hdr_at_base);
  assign window = {{BEAT_W{1'b0}}, beat_data_s4, win1, win2};
  assign hdr_lane = t_hdr_last[2:0];
  assign hdr_len = t_hdr_new ? window[({2'b00, t_hdr_sum[2:0]}+HDR_FIRST+6)*8+:8] :
      window[({2'b00, t_hdr_base[2:0]}+HDR_FIRST+6)*8+:8];
  assign hdr_ok = (t_hdr_new ? lane_ok[t_hdr_sum[2:0]] : lane_ok[t_hdr_base[2:0]]) && (!udp || csum_ok);

  // the bus and length checks for every lane the header can end in, so the
  // lane only selects a result
  always @(*) begin
    for (end_lane = 0; end_lane < KEEP_W; end_lane = end_lane + 1) begin
      lane_ok[end_lane] = (window[(end_lane+HDR_FIRST)*8+:8] <= 8'd15) &&
          length_ok(window[(end_lane+HDR_FIRST+6)*8+:8], window[(end_lane+HDR_FIRST+5)*8]);
    end
  end

  // Where a new PDU ends, found without its end position. The header ends
  // in this beat, so the PDU does too when it fits in the lanes left, and on
  // the last beat it runs past the frame when its length reaches the bytes
  // left after the header.
  assign hdr_next = t_hdr_new ? (t_hdr_sum + TUN_PDU_HDR[POS_W-1:0]) :
      (t_hdr_base + TUN_PDU_HDR[POS_W-1:0]);
  assign hdr_sum = hdr_next + {3'd0, hdr_len};
  assign hdr_room = lanes - {1'b0, hdr_lane};
  assign hdr_ends_here = (hdr_len[7:3] == 5'd0) && (hdr_len[2:0] <= ~hdr_lane);
  assign hdr_past_end = (hdr_len[7:4] != 4'd0) || (hdr_len[3:0] >= hdr_room);
  assign t_ends_here = (beat_index_s4 == {1'b0, t_last[POS_W-1:3]});
  assign t_past_end = ({2'b00, t_last} >= frame_len_s4);

  always @(*) begin
    phase_n = phase;
    hdr_base_n = t_hdr_last;
    left_n = t_left;
    fail_n = t_fail && !first_beat;
    tried_n = t_tried && !first_beat;
    open_n = t_open && !first_beat;
    first_n = t_first;
    last_n = t_last;
    len_n = t_len;
    data_n = t_data && !first_beat;
    pdu_accept = 1'b0;
    pdu_zero = 1'b0;
    if (count_hit) begin
      if (count_ok) begin
        phase_n = PH_HDR;
        hdr_base_n = p0_hdr;
        left_n = count_byte[LEFT_W-1:0];
      end else begin
        phase_n = PH_DONE;
        fail_n  = 1'b1;
      end
    end else if (hdr_hit) begin
      if (hdr_ok) begin
        pdu_accept = 1'b1;
        pdu_zero = (hdr_len == 8'd0);
        tried_n = 1'b1;
        first_n = t_hdr_last + 1'b1;
        last_n = t_hdr_last + {3'd0, hdr_len};
        len_n = hdr_len[PLEN_W-1:0];
        data_n = (hdr_len != 8'd0);
        open_n = (hdr_len != 8'd0);
        left_n = t_left - 1'b1;
        if (t_left == {{(LEFT_W - 1) {1'b0}}, 1'b1}) begin
          phase_n = PH_DONE;
        end
      end else begin
        phase_n = PH_DONE;
        fail_n  = 1'b1;
      end
    end
    ends_here = pdu_accept ? hdr_ends_here : t_ends_here;
    past_end  = pdu_accept ? hdr_past_end : t_past_end;
    if (open_n && ends_here) begin
      open_n = 1'b0;
    end
  end

  // a PDU or header still missing at the last beat fails the format
  assign trunc = beat_last_s4 && data_n && past_end;
  assign frame_fail = fail_n || trunc || (active && beat_last_s4 && (phase_n != PH_DONE)) ||
      (beat_last_s4 && open_n);

  reg beat_valid_s5;
  reg [BEAT_W-1:0] beat_data_s5;
  reg beat_last_s5;
  reg beat_user_s5;
  reg [INDEX_W-1:0] beat_index_s5;
  reg [STAMP_W-1:0] beat_stamp_s5;
  reg [FRAC_W-1:0] beat_frac_s5;
  reg [FLEN_W-1:0] frame_len_s5;
  reg key_valid_s5;
  reg [KEY_W-1:0] key_s5;
  reg tun_start_s5;
  wire tun_active_s5;
  reg tun_fail_s5;
  wire tun_tried_s5;
  reg pdu_key_valid_s5;
  reg [2:0] hdr_lane_s5;
  reg pdu_zero_s5;
  reg pdu_trunc_s5;
  wire pdu_data_s5;
  wire [POS_W-1:0] pdu_first_s5;
  wire [POS_W-1:0] pdu_last_s5;
  wire [PLEN_W-1:0] pdu_len_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t_active <= 1'b0;
      t_udp <= 1'b0;
      t_p0 <= {POS_W{1'b0}};
      t_p0_hdr <= {POS_W{1'b0}};
      t_phase <= PH_COUNT;
      t_hdr_base <= {POS_W{1'b0}};
      t_hdr_sum <= {POS_W{1'b0}};
      t_hdr_new <= 1'b0;
      t_left <= {LEFT_W{1'b0}};
      t_fail <= 1'b0;
      t_tried <= 1'b0;
      t_open <= 1'b0;
      t_first <= {POS_W{1'b0}};
      t_last <= {POS_W{1'b0}};
      t_len <= {PLEN_W{1'b0}};
      t_data <= 1'b0;
      beat_valid_s5 <= 1'b0;
      key_valid_s5 <= 1'b0;
      tun_start_s5 <= 1'b0;
      pdu_key_valid_s5 <= 1'b0;
      pdu_zero_s5 <= 1'b0;
      pdu_trunc_s5 <= 1'b0;
    end else begin
      if (beat_valid_s4) begin
        t_active <= active;
        t_udp <= udp;
        t_p0 <= p0;
        t_p0_hdr <= p0_hdr;
        t_phase <= phase_n;
        t_hdr_base <= hdr_base_n;
        t_hdr_sum <= hdr_sum;
        t_hdr_new <= pdu_accept;
        t_left <= left_n;
        t_fail <= fail_n;
        t_tried <= tried_n;
        t_open <= open_n;
        t_first <= first_n;
        t_last <= last_n;
        t_len <= len_n;
        t_data <= data_n;
      end
      beat_valid_s5 <= beat_valid_s4;
      key_valid_s5 <= beat_valid_s4 && key_valid_s4;
      tun_start_s5 <= beat_valid_s4 && tun_start_s4;
      pdu_key_valid_s5 <= beat_valid_s4 && pdu_accept;
      pdu_zero_s5 <= beat_valid_s4 && pdu_accept && pdu_zero;
      pdu_trunc_s5 <= beat_valid_s4 && trunc;
    end
  end

  always @(posedge clk) begin
    if (beat_valid_s4) begin
      win1 <= beat_data_s4;
      win2 <= win1;
      win3 <= win2;
      beat_data_s5 <= beat_data_s4;
      beat_last_s5 <= beat_last_s4;
      beat_user_s5 <= beat_user_s4;
      beat_index_s5 <= beat_index_s4;
      beat_stamp_s5 <= beat_stamp_s4;
      beat_frac_s5 <= beat_frac_s4;
      frame_len_s5 <= frame_len_s4;
      key_s5 <= key_s4;
      tun_fail_s5 <= active && frame_fail;
      hdr_lane_s5 <= hdr_lane;
    end
  end

  // The stage 4 state registers hold the values of this beat through stage
  // 5. Reading them here, rather than copies, keeps the load on the header
  // decision of stage 4 low.
  assign tun_active_s5 = t_active;
  assign tun_tried_s5 = t_tried;
  assign pdu_data_s5 = t_data;
  assign pdu_first_s5 = t_first;
  assign pdu_last_s5 = t_last;
  assign pdu_len_s5 = t_len;

  // stage 5: the header fields that only the PDU key and stamp carry, read
  // from the same window, which has shifted by one beat
  wire [WIN_W-1:0] window_s5;
  wire [TUN_PDU_HDR*8-1:0] hdr_bytes_s5;
  wire [7:0] hdr_bus_s5;
  wire [5:0] hdr_ident_hi_s5;
  wire [23:0] hdr_ident_lo_s5;
  wire [2:0] hdr_flags_s5;
  wire [31:0] hdr_stamp_s5;
  wire [CAN_ID_W-1:0] hdr_id_s5;
  wire unused_hdr_bits;

  assign window_s5 = {{BEAT_W{1'b0}}, win1, win2, win3};
  assign hdr_bytes_s5 = window_s5[({2'b00, hdr_lane_s5}+HDR_FIRST)*8+:TUN_PDU_HDR*8];
  assign hdr_bus_s5 = hdr_bytes_s5[0+:8];
  assign hdr_ident_hi_s5 = {hdr_bytes_s5[15], hdr_bytes_s5[8+:5]};
  assign hdr_ident_lo_s5 = {hdr_bytes_s5[16+:8], hdr_bytes_s5[24+:8], hdr_bytes_s5[32+:8]};
  assign hdr_flags_s5 = hdr_bytes_s5[40+:3];
  assign hdr_stamp_s5 = {
    hdr_bytes_s5[56+:8], hdr_bytes_s5[64+:8], hdr_bytes_s5[72+:8], hdr_bytes_s5[80+:8]
  };
  assign hdr_id_s5 = hdr_ident_hi_s5[5] ? {hdr_ident_hi_s5[4:0], hdr_ident_lo_s5} :
      {18'd0, hdr_ident_lo_s5[10:0]};
  assign unused_hdr_bits = ^{hdr_bytes_s5[43+:13], hdr_bytes_s5[13+:2], hdr_bus_s5[7:BUS_W]};

  // stage 5: which bytes of this beat are PDU data, rotated to their cell lane
  wire [7:0] first_beat_index;
  wire [7:0] last_beat_index;
  wire in_range;
  wire [2:0] lane_lo;
  wire [2:0] lane_hi;
  wire [2:0] shift;
  wire [PLEN_W-1:0] byte_lo;
  wire [PLEN_W-1:0] byte_hi;
  wire [PLEN_W-1:0] beat_pos;
  wire data_end;
  reg [KEEP_W-1:0] lane_enable;
  reg [BEAT_W-1:0] rotated;
  reg [KEEP_W-1:0] rotated_enable;
  integer q;

  assign first_beat_index = pdu_first_s5[POS_W-1:3];
  assign last_beat_index = pdu_last_s5[POS_W-1:3];
  assign in_range = pdu_data_s5 && ({1'b0, first_beat_index} <= beat_index_s5) &&
      ({1'b0, last_beat_index} >= beat_index_s5);
  assign lane_lo = ({1'b0, first_beat_index} == beat_index_s5) ? pdu_first_s5[2:0] : 3'd0;
  assign lane_hi = ({1'b0, last_beat_index} == beat_index_s5) ? pdu_last_s5[2:0] : 3'd7;
  assign shift = pdu_first_s5[2:0];
  assign beat_pos = {beat_index_s5[3:0], 3'b000};
  assign byte_lo = beat_pos + {4'd0, lane_lo} - pdu_first_s5[PLEN_W-1:0];
  assign byte_hi = beat_pos + {4'd0, lane_hi} - pdu_first_s5[PLEN_W-1:0];
  assign data_end = in_range && ({1'b0, last_beat_index} == beat_index_s5) && !pdu_trunc_s5;

  always @(*) begin
    for (q = 0; q < KEEP_W; q = q + 1) begin
      lane_enable[q] = in_range && (q[2:0] >= lane_lo) && (q[2:0] <= lane_hi);
    end
    for (q = 0; q < KEEP_W; q = q + 1) begin
      rotated[q*8+:8]   = byte_of(beat_data_s5, q[2:0] + shift);
      rotated_enable[q] = lane_enable[q[2:0]+shift];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s6 <= 1'b0;
      key_valid_s6 <= 1'b0;
      tun_start_s6 <= 1'b0;
      pdu_key_valid_s6 <= 1'b0;
      pdu_cell0_full_s6 <= 1'b0;
      pdu_cell0_last_s6 <= 1'b0;
      pdu_cell1_last_s6 <= 1'b0;
      pdu_close_s6 <= 1'b0;
      pdu_trunc_s6 <= 1'b0;
    end else begin
      beat_valid_s6 <= beat_valid_s5;
      key_valid_s6 <= key_valid_s5;
      tun_start_s6 <= tun_start_s5;
      pdu_key_valid_s6 <= pdu_key_valid_s5;
      pdu_cell0_full_s6 <= in_range && (pdu_len_s5 > 7'd32) && (byte_lo <= 7'd31) && (byte_hi >= 7'd31);
      pdu_cell0_last_s6 <= data_end && (pdu_len_s5 <= 7'd32);
      pdu_cell1_last_s6 <= data_end && (pdu_len_s5 > 7'd32);
      pdu_close_s6 <= data_end || pdu_zero_s5 || pdu_trunc_s5;
      pdu_trunc_s6 <= pdu_trunc_s5;
    end
  end

  always @(posedge clk) begin
    if (beat_valid_s5) begin
      beat_data_s6 <= beat_data_s5;
      beat_last_s6 <= beat_last_s5;
      beat_user_s6 <= beat_user_s5;
      beat_index_s6 <= beat_index_s5;
      beat_stamp_s6 <= beat_stamp_s5;
      beat_frac_s6 <= beat_frac_s5;
      frame_len_s6 <= frame_len_s5;
      key_s6 <= key_s5;
      tun_active_s6 <= tun_active_s5;
      tun_fail_s6 <= tun_fail_s5;
      tun_tried_s6 <= tun_tried_s5;
      pdu_key_s6 <= {KEY_TYPE_CAN, source, hdr_bus_s5[BUS_W-1:0], hdr_ident_hi_s5[5], hdr_id_s5};
      pdu_flags_s6 <= hdr_flags_s5;
      pdu_stamp_s6 <= hdr_stamp_s5;
      pdu_len_s6 <= pdu_len_s5;
      pdu_data_s6 <= rotated;
      pdu_enable_s6 <= rotated_enable;
      pdu_shift_s6 <= shift;
      pdu_word_s6 <= beat_index_s5[3:0] - first_beat_index[3:0];
    end
  end

endmodule
