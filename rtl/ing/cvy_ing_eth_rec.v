module cvy_ing_eth_rec (
    clk,
    rst_n,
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
    pdu_trunc_s6,
    rec_free,
    rec_valid,
    rec_spec_abort,
    rec_key_valid,
    rec_key,
    rec_key_stamp,
    rec_key_frac,
    rec_key_flags,
    rec_key_stamp32,
    rec_cell_valid,
    rec_cell_last,
    rec_cell_data,
    rec_tail_valid,
    rec_tail_data,
    rec_close_valid,
    rec_close_kind,
    rec_close_len,
    rec_close_reason,
    rec_end_valid,
    rec_end_reason,
    rec_end_stamp,
    rec_end_drop,
    shed_drop
);

  `include "cvy_defs.vh"

  localparam INDEX_W = 9;
  localparam FLEN_W = 13;
  localparam PLEN_W = 7;
  localparam FREE_W = 6;
  localparam CELL_WORDS = CELL_BYTES / KEEP_W;
  localparam PDU_WORDS = 2 * CELL_WORDS;
  localparam [31:0] LAST_STORED_FULL = MAX_FRAME / 8 - 1;
  localparam [INDEX_W-1:0] LAST_STORED_BEAT = LAST_STORED_FULL[INDEX_W-1:0];
  // slots kept back for the close and the end of a frame that starts shedding
  localparam [FREE_W-1:0] RESERVE = 6'd2;
  localparam STAMP_GROUP = 14;
  localparam STAMP_COPIES = (STAMP_W + STAMP_GROUP - 1) / STAMP_GROUP;

  input wire clk;
  input wire rst_n;
  input wire beat_valid_s6;
  input wire [BEAT_W-1:0] beat_data_s6;
  input wire beat_last_s6;
  input wire beat_user_s6;
  input wire [INDEX_W-1:0] beat_index_s6;
  input wire [STAMP_W-1:0] beat_stamp_s6;
  input wire [FRAC_W-1:0] beat_frac_s6;
  input wire [FLEN_W-1:0] frame_len_s6;
  input wire key_valid_s6;
  input wire [KEY_W-1:0] key_s6;
  input wire tun_start_s6;
  input wire tun_active_s6;
  input wire tun_fail_s6;
  input wire tun_tried_s6;
  input wire pdu_key_valid_s6;
  input wire [KEY_W-1:0] pdu_key_s6;
  input wire [2:0] pdu_flags_s6;
  input wire [31:0] pdu_stamp_s6;
  input wire [PLEN_W-1:0] pdu_len_s6;
  input wire [BEAT_W-1:0] pdu_data_s6;
  input wire [KEEP_W-1:0] pdu_enable_s6;
  input wire [2:0] pdu_shift_s6;
  input wire [3:0] pdu_word_s6;
  input wire pdu_cell0_full_s6;
  input wire pdu_cell0_last_s6;
  input wire pdu_cell1_last_s6;
  input wire pdu_close_s6;
  input wire pdu_trunc_s6;
  input wire [FREE_W-1:0] rec_free;
  output reg rec_valid;
  output reg rec_spec_abort;
  output reg rec_key_valid;
  output reg [KEY_W-1:0] rec_key;
  output reg [STAMP_W-1:0] rec_key_stamp;
  output reg [FRAC_W-1:0] rec_key_frac;
  output reg [2:0] rec_key_flags;
  output reg [31:0] rec_key_stamp32;
  output reg rec_cell_valid;
  output reg rec_cell_last;
  output reg [CELL_W-1:0] rec_cell_data;
  output reg rec_tail_valid;
  output reg [BEAT_W-1:0] rec_tail_data;
  output reg rec_close_valid;
  output reg rec_close_kind;
  output reg [LEN_W-1:0] rec_close_len;
  output reg [REASON_W-1:0] rec_close_reason;
  output reg rec_end_valid;
  output reg [REASON_W-1:0] rec_end_reason;
  output reg [STAMP_W-1:0] rec_end_stamp;
  output reg rec_end_drop;
  output reg shed_drop;

  // a rotated lane that wrapped belongs to the word before
  function lane_wraps;
    input [2:0] lane;
    input [2:0] shift;
    begin
      lane_wraps = ({1'b0, lane} + {1'b0, shift}) >= 4'd8;
    end
  endfunction

  // stage 6: frame cells at beat lanes, PDU data into its own two cells
  reg eth_stopped;
  reg [BEAT_W-1:0] eth_word[0:CELL_WORDS-1];
  reg [BEAT_W-1:0] pdu_word[0:PDU_WORDS-1];

  wire first_beat_s6;
  wire eth_stop_now;
  wire eth_store;
  integer w;
  integer q;

  assign first_beat_s6 = (beat_index_s6 == {INDEX_W{1'b0}});
  assign eth_stop_now = (eth_stopped && !first_beat_s6) || tun_start_s6;
  assign eth_store = !eth_stop_now && (beat_index_s6 <= LAST_STORED_BEAT);

  reg beat_valid_s7;
  reg beat_last_s7;
  reg beat_user_s7;
  reg [STAMP_W-1:0] beat_stamp_s7;
  reg [FRAC_W-1:0] beat_frac_s7;
  reg [FLEN_W-1:0] frame_len_s7;
  reg key_valid_s7;
  reg [KEY_W-1:0] key_s7;
  reg tun_start_s7;
  reg tun_active_s7;
  reg tun_fail_s7;
  reg tun_tried_s7;
  reg pdu_key_valid_s7;
  reg [KEY_W-1:0] pdu_key_s7;
  reg [2:0] pdu_flags_s7;
  reg [31:0] pdu_stamp_s7;
  reg [PLEN_W-1:0] pdu_len_s7;
  reg pdu_cell0_full_s7;
  reg pdu_cell0_last_s7;
  reg pdu_cell1_last_s7;
  reg pdu_close_s7;
  reg pdu_trunc_s7;
  reg eth_cell_s7;
  reg eth_cell_sel_s7;

  // The first-beat decode is registered a stage early, once for the record
  // control and once per group of stamp selects, so the record valid and the
  // queue push behind it start at a register with a light load. The copies
  // carry keep, or synthesis joins them into one register.
  (* keep *) reg first_beat_s7;
  (* keep *) reg [STAMP_COPIES-1:0] first_beat_stamp_s7;
  (* keep *) reg first_beat_frac_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eth_stopped <= 1'b0;
      beat_valid_s7 <= 1'b0;
      key_valid_s7 <= 1'b0;
      tun_start_s7 <= 1'b0;
      pdu_key_valid_s7 <= 1'b0;
      pdu_cell0_full_s7 <= 1'b0;
      pdu_cell0_last_s7 <= 1'b0;
      pdu_cell1_last_s7 <= 1'b0;
      pdu_close_s7 <= 1'b0;
      pdu_trunc_s7 <= 1'b0;
      eth_cell_s7 <= 1'b0;
    end else begin
      if (beat_valid_s6) begin
        eth_stopped <= eth_stop_now;
      end
      beat_valid_s7 <= beat_valid_s6;
      key_valid_s7 <= beat_valid_s6 && key_valid_s6;
      tun_start_s7 <= beat_valid_s6 && tun_start_s6;
      pdu_key_valid_s7 <= beat_valid_s6 && pdu_key_valid_s6;
      pdu_cell0_full_s7 <= beat_valid_s6 && pdu_cell0_full_s6;
      pdu_cell0_last_s7 <= beat_valid_s6 && pdu_cell0_last_s6;
      pdu_cell1_last_s7 <= beat_valid_s6 && pdu_cell1_last_s6;
      pdu_close_s7 <= beat_valid_s6 && pdu_close_s6;
      pdu_trunc_s7 <= beat_valid_s6 && pdu_trunc_s6;
      eth_cell_s7 <= beat_valid_s6 && eth_store && ((beat_index_s6[1:0] == 2'd3) || beat_last_s6);
    end
  end

  // the PDU byte masks are decoded here from the length, a stage ahead of
  // their use, because the compares sit in front of the record queue
  reg [CELL_BYTES-1:0] pdu_keep0_s7;
  reg [CELL_BYTES-1:0] pdu_keep1_s7;
  integer keep_index;

  always @(posedge clk) begin
    if (beat_valid_s6) begin
      beat_last_s7 <= beat_last_s6;
      beat_user_s7 <= beat_user_s6;
      beat_stamp_s7 <= beat_stamp_s6;
      beat_frac_s7 <= beat_frac_s6;
      frame_len_s7 <= frame_len_s6;
      key_s7 <= key_s6;
      tun_active_s7 <= tun_active_s6;
      tun_fail_s7 <= tun_fail_s6;
      tun_tried_s7 <= tun_tried_s6;
      pdu_key_s7 <= pdu_key_s6;
      pdu_flags_s7 <= pdu_flags_s6;
      pdu_stamp_s7 <= pdu_stamp_s6;
      pdu_len_s7 <= pdu_len_s6;
      first_beat_s7 <= first_beat_s6;
      first_beat_stamp_s7 <= {STAMP_COPIES{first_beat_s6}};
      first_beat_frac_s7 <= first_beat_s6;
      for (keep_index = 0; keep_index < CELL_BYTES; keep_index = keep_index + 1) begin
        pdu_keep0_s7[keep_index] <= (keep_index < pdu_len_s6);
        pdu_keep1_s7[keep_index] <= (pdu_len_s6 > 7'd32) && (keep_index + 32 < pdu_len_s6);
      end
      if (eth_store) begin
        eth_word[beat_index_s6[1:0]] <= beat_data_s6;
      end
      for (w = 0; w < PDU_WORDS; w = w + 1) begin
        for (q = 0; q < KEEP_W; q = q + 1) begin
          if (pdu_enable_s6[q] && ((!lane_wraps(
                  q[2:0], pdu_shift_s6
              ) && (w[3:0] == pdu_word_s6)) || (lane_wraps(
                  q[2:0], pdu_shift_s6
              ) && (w[3:0] + 4'd1 == pdu_word_s6)))) begin
            pdu_word[w][q*8+:8] <= pdu_data_s6[q*8+:8];
          end
        end
      end
    end
  end

  // stage 7: one record per beat
  reg [STAMP_W-1:0] frame_start;
  reg [FRAC_W-1:0] frame_frac;
  reg shedding;
  reg eth_open;
  reg pdu_open;
  reg frame_keyed;
  reg eth_closed;

  reg [STAMP_W-1:0] start_stamp;
  wire [FRAC_W-1:0] start_frac;
  wire length_bad;
  wire rx_error;
  wire [REASON_W-1:0] frame_reason;
  wire [CELL_W-1:0] eth_cell;
  wire [CELL_W-1:0] pdu_cell0;
  wire [CELL_W-1:0] pdu_cell1;
  reg [CELL_W-1:0] eth_mask;
  reg [CELL_W-1:0] pdu_mask0;
  reg [CELL_W-1:0] pdu_mask1;
  wire [5:0] eth_rest;
  integer b;
  integer stamp_bit;

  always @(*) begin
    for (stamp_bit = 0; stamp_bit < STAMP_W; stamp_bit = stamp_bit + 1) begin
      start_stamp[stamp_bit] = first_beat_stamp_s7[stamp_bit/STAMP_GROUP] ? beat_stamp_s7[stamp_bit] :
          frame_start[stamp_bit];
    end
  end

  assign start_frac = first_beat_frac_s7 ? beat_frac_s7 : frame_frac;
  assign length_bad = (frame_len_s7 < MIN_FRAME) || (frame_len_s7 > MAX_FRAME);
  assign rx_error = beat_user_s7;
  assign frame_reason = rx_error ? RSN_RX_ERROR : length_bad ? RSN_LENGTH :
      tun_fail_s7 ? RSN_TUN_FORMAT : RSN_NONE;

  assign eth_cell = {eth_word[3], eth_word[2], eth_word[1], eth_word[0]};
  assign pdu_cell0 = {pdu_word[3], pdu_word[2], pdu_word[1], pdu_word[0]};
  assign pdu_cell1 = {pdu_word[7], pdu_word[6], pdu_word[5], pdu_word[4]};
  assign eth_rest = (beat_last_s7 && (frame_len_s7[4:0] != 5'd0)) ? {1'b0, frame_len_s7[4:0]} : 6'd32;

  // bytes past the end are stored as zero
  always @(*) begin
    for (b = 0; b < CELL_BYTES; b = b + 1) begin
      eth_mask[b*8+:8]  = (b < eth_rest) ? 8'hff : 8'h00;
      pdu_mask0[b*8+:8] = {8{pdu_keep0_s7[b]}};
      pdu_mask1[b*8+:8] = {8{pdu_keep1_s7[b]}};
    end
  end

  // wanted record
  wire want_spec;
  wire want_key;
  wire [KEY_W-1:0] want_key_value;
  wire want_eth_cell;
  wire want_pdu_cell;
  wire want_cell;
  wire want_tail;
  wire want_eth_close;
  wire want_close;
  wire want_end;
  wire want_any;
  wire eth_open_now;
  wire pdu_open_now;
  wire keyed_now;
  wire closed_now;
  wire shedding_now;
  wire shed_start;
  wire take;

  assign want_spec = tun_start_s7 && eth_open_now;
  assign want_key = key_valid_s7 || pdu_key_valid_s7;
  assign want_key_value = pdu_key_valid_s7 ? pdu_key_s7 : key_s7;
  assign want_eth_cell = eth_cell_s7;
  assign want_pdu_cell = pdu_cell0_full_s7 || pdu_cell0_last_s7 || pdu_cell1_last_s7;
  assign want_cell = want_eth_cell || want_pdu_cell;
  assign want_tail = pdu_cell0_full_s7 && pdu_cell1_last_s7;
  assign want_eth_close = beat_last_s7 && !tun_active_s7;
  assign want_close = want_eth_close || pdu_close_s7;
  assign want_end = beat_last_s7;
  assign want_any = beat_valid_s7 && (want_spec || want_key || want_cell || want_close || want_end);

  assign eth_open_now = eth_open && !first_beat_s7;
  assign pdu_open_now = pdu_open && !first_beat_s7;
  assign keyed_now = frame_keyed && !first_beat_s7;
  assign closed_now = eth_closed && !first_beat_s7;
  assign shedding_now = shedding && !first_beat_s7;
  assign shed_start = want_any && !shedding_now && (rec_free <= RESERVE);
  assign take = want_any && !shedding_now && !shed_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_start <= {STAMP_W{1'b0}};
      frame_frac <= {FRAC_W{1'b0}};
      shedding <= 1'b0;
      eth_open <= 1'b0;
      pdu_open <= 1'b0;
      frame_keyed <= 1'b0;
      eth_closed <= 1'b0;
    end else if (beat_valid_s7) begin
      frame_start <= start_stamp;
      frame_frac <= start_frac;
      shedding <= shedding_now || shed_start;
      if (take) begin
        eth_open <= (eth_open_now || want_eth_cell || key_valid_s7) && !want_spec && !want_eth_close;
        pdu_open <= (pdu_open_now || pdu_key_valid_s7) && !pdu_close_s7;
        frame_keyed <= keyed_now || want_key;
        eth_closed <= closed_now || want_eth_close;
      end else if (shed_start || shedding_now) begin
        eth_open <= 1'b0;
        pdu_open <= 1'b0;
        frame_keyed <= keyed_now;
        eth_closed <= closed_now || (shed_start && eth_open_now && !tun_start_s7);
      end else begin
        eth_open <= eth_open_now;
        pdu_open <= pdu_open_now;
        frame_keyed <= keyed_now;
        eth_closed <= closed_now;
      end
    end
  end

  // a frame that finds too few slots sheds the rest: the open chain is closed
  // as buffer full, later PDUs and the frame itself are counted as drops
  always @(*) begin
    rec_valid = 1'b0;
    rec_spec_abort = 1'b0;
    rec_key_valid = 1'b0;
    rec_key = want_key_value;
    rec_key_stamp = start_stamp;
    rec_key_frac = start_frac;
    rec_key_flags = pdu_key_valid_s7 ? pdu_flags_s7 : 3'd0;
    rec_key_stamp32 = pdu_key_valid_s7 ? pdu_stamp_s7 : start_stamp[31:0];
    rec_cell_valid = 1'b0;
    rec_cell_last = 1'b0;
    rec_cell_data = eth_cell_sel_s7 ? (eth_cell & eth_mask) :
        (pdu_cell0_full_s7 || pdu_cell0_last_s7) ? (pdu_cell0 & pdu_mask0) : (pdu_cell1 & pdu_mask1);
    rec_tail_valid = 1'b0;
    rec_tail_data = pdu_word[CELL_WORDS] & pdu_mask1[BEAT_W-1:0];
    rec_close_valid = 1'b0;
    rec_close_kind = want_eth_close ? KIND_ETH : KIND_PDU;
    rec_close_len = want_eth_close ? frame_len_s7[LEN_W-1:0] : {4'd0, pdu_len_s7};
    rec_close_reason = want_eth_close ? (rx_error ? RSN_RX_ERROR : length_bad ? RSN_LENGTH : RSN_NONE) :
        pdu_trunc_s7 ? frame_reason : RSN_NONE;
    rec_end_valid = 1'b0;
    rec_end_reason = tun_active_s7 ? frame_reason : (rx_error ? RSN_RX_ERROR : length_bad ? RSN_LENGTH : RSN_NONE);
    rec_end_stamp = beat_stamp_s7;
    rec_end_drop = tun_active_s7 && !tun_tried_s7;
    shed_drop = 1'b0;
    if (take) begin
      rec_valid = 1'b1;
      rec_spec_abort = want_spec;
      rec_key_valid = want_key;
      rec_cell_valid = want_cell;
      rec_cell_last = want_eth_cell ? beat_last_s7 : (pdu_cell0_last_s7 || (pdu_cell1_last_s7 && !pdu_cell0_full_s7));
      rec_tail_valid = want_tail;
      rec_close_valid = want_close;
      rec_end_valid = want_end;
    end else if (shed_start) begin
      rec_spec_abort = want_spec;
      rec_close_valid = (eth_open_now && !tun_start_s7) || pdu_open_now;
      rec_close_kind = pdu_open_now ? KIND_PDU : KIND_ETH;
      rec_close_reason = RSN_BUF_FULL;
      rec_end_valid = want_end && keyed_now;
      rec_end_drop = 1'b0;
      rec_valid = rec_spec_abort || rec_close_valid || rec_end_valid;
      shed_drop = pdu_key_valid_s7 ||
          (want_end && !keyed_now && (tun_active_s7 ? !tun_tried_s7 : !(eth_open_now && !tun_start_s7) && !closed_now));
    end else if (want_any) begin
      rec_end_valid = want_end && keyed_now;
      rec_end_drop = 1'b0;
      rec_valid = rec_end_valid;
      shed_drop = pdu_key_valid_s7 ||
          (want_end && !keyed_now && (tun_active_s7 ? !tun_tried_s7 : !closed_now));
    end
  end

  // The cell data select has a copy of eth_cell_s7 of its own, which keeps
  // its wide load off the record valid and the queue count behind it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eth_cell_sel_s7 <= 1'b0;
    end else begin
      eth_cell_sel_s7 <= beat_valid_s6 && eth_store && ((beat_index_s6[1:0] == 2'd3) || beat_last_s6);
    end
  end

endmodule
