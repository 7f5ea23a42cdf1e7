module cvy_ing_can (
    clk,
    rst_n,
    init_done,
    can_rx_valid,
    can_rx_ready,
    can_rx_data,
    can_rx_last,
    can_rx_id,
    can_rx_ide,
    can_rx_fdf,
    can_rx_brs,
    can_rx_esi,
    can_rx_dlc,
    can_rx_stamp,
    time_ns,
    epoch,
    rec_free,
    rec_valid,
    rec_key_valid,
    rec_key,
    rec_key_stamp,
    rec_key_frac,
    rec_key_flags,
    rec_key_stamp32,
    rec_cell_valid,
    rec_cell_last,
    rec_cell_data,
    rec_close_valid,
    rec_close_len,
    rec_close_reason,
    rec_end_valid,
    rec_end_reason,
    rec_end_stamp
);

  `include "cvy_defs.vh"

  localparam FREE_W = 6;
  localparam BUS_IDX_W = 4;
  localparam INDEX_W = 4;
  localparam PLEN_W = 7;
  localparam CELL_WORDS = CELL_BYTES / 8;
  // three records per frame, and up to three of the previous frame still in flight
  localparam [FREE_W-1:0] ADMIT = 6'd6;

  input wire clk;
  input wire rst_n;
  input wire init_done;
  input wire [NUM_CAN-1:0] can_rx_valid;
  output wire [NUM_CAN-1:0] can_rx_ready;
  input wire [NUM_CAN*BEAT_W-1:0] can_rx_data;
  input wire [NUM_CAN-1:0] can_rx_last;
  input wire [NUM_CAN*CAN_ID_W-1:0] can_rx_id;
  input wire [NUM_CAN-1:0] can_rx_ide;
  input wire [NUM_CAN-1:0] can_rx_fdf;
  input wire [NUM_CAN-1:0] can_rx_brs;
  input wire [NUM_CAN-1:0] can_rx_esi;
  input wire [NUM_CAN*DLC_W-1:0] can_rx_dlc;
  input wire [NUM_CAN*TIME_W-1:0] can_rx_stamp;
  input wire [TIME_W-1:0] time_ns;
  input wire [EPOCH_W-1:0] epoch;
  input wire [FREE_W-1:0] rec_free;
  output reg rec_valid;
  output reg rec_key_valid;
  output wire [KEY_W-1:0] rec_key;
  output wire [STAMP_W-1:0] rec_key_stamp;
  output wire [FRAC_W-1:0] rec_key_frac;
  output wire [2:0] rec_key_flags;
  output wire [31:0] rec_key_stamp32;
  output reg rec_cell_valid;
  output reg rec_cell_last;
  output wire [CELL_W-1:0] rec_cell_data;
  output reg rec_close_valid;
  output wire [LEN_W-1:0] rec_close_len;
  output wire [REASON_W-1:0] rec_close_reason;
  output reg rec_end_valid;
  output wire [REASON_W-1:0] rec_end_reason;
  output wire [STAMP_W-1:0] rec_end_stamp;

  function [PLEN_W-1:0] dlc_length;
    input [DLC_W-1:0] dlc;
    input fdf;
    begin
      if (dlc <= 4'd8) begin
        dlc_length = {3'd0, dlc};
      end else if (!fdf) begin
        dlc_length = 7'd8;
      end else begin
        case (dlc)
          4'd9: dlc_length = 7'd12;
          4'd10: dlc_length = 7'd16;
          4'd11: dlc_length = 7'd20;
          4'd12: dlc_length = 7'd24;
          4'd13: dlc_length = 7'd32;
          4'd14: dlc_length = 7'd48;
          default: dlc_length = 7'd64;
        endcase
      end
    end
  endfunction

  // bus selection, one whole frame at a time
  reg active;
  reg [BUS_IDX_W-1:0] bus;
  reg [NUM_CAN-1:0] synced;
  reg [INDEX_W-1:0] index;

  wire [NUM_CAN-1:0] pick;
  wire pick_any;
  reg [BUS_IDX_W-1:0] pick_bus;
  wire accept;
  wire [BEAT_W-1:0] in_data;
  wire in_last;
  wire [CAN_ID_W-1:0] in_id;
  wire in_ide;
  wire [2:0] in_flags;
  wire [DLC_W-1:0] in_dlc;
  wire [TIME_W-1:0] in_stamp;
  integer i;

  assign pick_any = init_done && !active && (rec_free >= ADMIT) && (can_rx_valid != {NUM_CAN{1'b0}});

  cvy_ing_rr #(
      .N(NUM_CAN)
  ) u_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (can_rx_valid),
      .take (pick_any),
      .grant(pick)
  );

  always @(*) begin
    pick_bus = {BUS_IDX_W{1'b0}};
    for (i = 0; i < NUM_CAN; i = i + 1) begin
      if (pick[i]) begin
        pick_bus = i[BUS_IDX_W-1:0];
      end
    end
  end

  assign can_rx_ready = active ? ({{(NUM_CAN - 1) {1'b0}}, 1'b1} << bus) : {NUM_CAN{1'b0}};
  assign accept = active && can_rx_valid[bus];
  assign in_data = can_rx_data[bus*BEAT_W+:BEAT_W];
  assign in_last = can_rx_last[bus];
  assign in_id = can_rx_ide[bus] ? can_rx_id[bus*CAN_ID_W+:CAN_ID_W] :
      {18'd0, can_rx_id[bus*CAN_ID_W+:11]};
  assign in_ide = can_rx_ide[bus];
  assign in_flags = {can_rx_esi[bus], can_rx_brs[bus], can_rx_fdf[bus]};
  assign in_dlc = can_rx_dlc[bus*DLC_W+:DLC_W];
  assign in_stamp = can_rx_stamp[bus*TIME_W+:TIME_W];

  // the first frame of each bus after initialization is dropped whole
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      bus <= {BUS_IDX_W{1'b0}};
      synced <= {NUM_CAN{1'b0}};
      index <= {INDEX_W{1'b0}};
    end else begin
      if (pick_any) begin
        active <= 1'b1;
        bus <= pick_bus;
        index <= {INDEX_W{1'b0}};
      end else if (accept) begin
        if (in_last) begin
          active <= 1'b0;
          synced[bus] <= 1'b1;
        end
        if (index != {INDEX_W{1'b1}}) begin
          index <= index + 1'b1;
        end
      end
    end
  end

  // beat stage: header sampled with the first beat
  reg beat_valid_c1;
  reg [BEAT_W-1:0] beat_data_c1;
  reg beat_last_c1;
  reg [INDEX_W-1:0] beat_index_c1;
  reg [STAMP_W-1:0] beat_stamp_c1;
  reg [KEY_W-1:0] hdr_key;
  reg [STAMP_W-1:0] hdr_stamp;
  reg [2:0] hdr_flags;
  reg [PLEN_W-1:0] hdr_len;
  reg [3:0] hdr_beats;

  wire [PLEN_W-1:0] in_len;
  wire header_beat;

  assign in_len = dlc_length(in_dlc, in_flags[0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_c1 <= 1'b0;
    end else begin
      beat_valid_c1 <= accept && synced[bus];
    end
  end

  // The beat registers load in every cycle of a frame, and the header
  // registers until its first beat is taken. Both are read only for a beat
  // that was taken, so can_rx_valid reaches none of them.
  assign header_beat = active && (index == {INDEX_W{1'b0}});

  always @(posedge clk) begin
    if (active) begin
      beat_data_c1  <= in_data;
      beat_last_c1  <= in_last;
      beat_index_c1 <= index;
      beat_stamp_c1 <= {epoch, time_ns};
    end
    if (header_beat) begin
      hdr_key   <= {KEY_TYPE_CAN, 1'b0, bus, {BUS_W{1'b0}}, in_ide, in_id};
      hdr_stamp <= {epoch, in_stamp};
      hdr_flags <= in_flags;
      hdr_len   <= in_len;
      hdr_beats <= (in_len == 7'd0) ? 4'd1 : in_len[6:3] + {3'd0, (in_len[2:0] != 3'd0)};
    end
  end

  // cell stage
  reg [BEAT_W-1:0] cell_word[0:CELL_WORDS-1];
  reg [BEAT_W-1:0] masked;
  wire [PLEN_W-1:0] beat_pos_c1;
  wire beat_stored;
  integer b;

  assign beat_pos_c1 = {beat_index_c1[3:0], 3'b000};
  assign beat_stored = (beat_index_c1 < 4'd8);

  always @(*) begin
    for (b = 0; b < 8; b = b + 1) begin
      masked[b*8+:8] = ({1'b0, beat_pos_c1} + {5'd0, b[2:0]} < {1'b0, hdr_len}) ? beat_data_c1[b*8+:8] : 8'h00;
    end
  end

  reg rec_go;
  reg key_c2;
  reg cell_c2;
  reg last_c2;
  reg [1:0] lane_c2;
  reg [KEY_W-1:0] key_value_c2;
  reg [STAMP_W-1:0] key_stamp_c2;
  reg [2:0] flags_c2;
  reg [PLEN_W-1:0] len_c2;
  reg count_bad_c2;
  reg [STAMP_W-1:0] end_stamp_c2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_go  <= 1'b0;
      key_c2  <= 1'b0;
      cell_c2 <= 1'b0;
      last_c2 <= 1'b0;
    end else begin
      rec_go <= beat_valid_c1 && ((beat_index_c1 == 4'd0) || beat_last_c1 ||
                                  (beat_stored && (beat_index_c1[1:0] == 2'd3)));
      key_c2 <= beat_valid_c1 && (beat_index_c1 == 4'd0);
      cell_c2 <= beat_valid_c1 && beat_stored && ((beat_index_c1[1:0] == 2'd3) || beat_last_c1);
      last_c2 <= beat_valid_c1 && beat_last_c1;
    end
  end

  always @(posedge clk) begin
    if (beat_valid_c1) begin
      if (beat_stored) begin
        cell_word[beat_index_c1[1:0]] <= masked;
      end
      lane_c2 <= beat_index_c1[1:0];
      key_value_c2 <= hdr_key;
      key_stamp_c2 <= hdr_stamp;
      flags_c2 <= hdr_flags;
      len_c2 <= hdr_len;
      count_bad_c2 <= ({1'b0, beat_index_c1} + 5'd1 != {1'b0, hdr_beats});
      end_stamp_c2 <= beat_stamp_c1;
    end
  end

  // record stage; words past the last beat may hold an older frame
  reg [CELL_W-1:0] cell_mask;
  integer w;

  always @(*) begin
    for (w = 0; w < CELL_WORDS; w = w + 1) begin
      cell_mask[w*BEAT_W+:BEAT_W] = (w <= lane_c2) ? {BEAT_W{1'b1}} : {BEAT_W{1'b0}};
    end
    rec_valid = rec_go;
    rec_key_valid = key_c2;
    rec_cell_valid = cell_c2;
    rec_cell_last = last_c2;
    rec_close_valid = last_c2;
    rec_end_valid = last_c2;
  end

  assign rec_key = key_value_c2;
  assign rec_key_stamp = key_stamp_c2;
  assign rec_key_frac = {FRAC_W{1'b0}};
  assign rec_key_flags = flags_c2;
  assign rec_key_stamp32 = key_stamp_c2[31:0];
  assign rec_cell_data = {cell_word[3], cell_word[2], cell_word[1], cell_word[0]} & cell_mask;
  assign rec_close_len = {4'd0, len_c2};
  assign rec_close_reason = count_bad_c2 ? RSN_RX_ERROR : RSN_NONE;
  assign rec_end_reason = count_bad_c2 ? RSN_RX_ERROR : RSN_NONE;
  assign rec_end_stamp = end_stamp_c2;

endmodule
