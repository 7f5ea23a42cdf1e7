module cvy_mac_check (
    clk,
    rst_n,
    aes_out_valid,
    aes_out_block,
    aes_out_tag,
    res_wr_en,
    res_wr_lane,
    res_wr_data,
    res_rd_lane,
    mac_res_valid,
    mac_res_chan,
    mac_res_tag,
    mac_res_replay,
    mac_res_pass,
    mac_res_reason,
    mac_res_fresh,
    mac_res_ref
);

  `include "cvy_defs.vh"

  localparam BLOCK_W = 128;
  localparam LANE_W = 5;
  localparam NUM_LANE = 20;
  localparam AES_TAG_W = LANE_W + 2;
  localparam RES_W = TAG_W + 1 + REASON_W + MAC_LEN_W + BLOCK_W + 2 * FRESH_W + 1;

  input wire clk;
  input wire rst_n;
  input wire aes_out_valid;
  input wire [BLOCK_W-1:0] aes_out_block;
  input wire [AES_TAG_W-1:0] aes_out_tag;
  input wire res_wr_en;
  input wire [LANE_W-1:0] res_wr_lane;
  input wire [RES_W-1:0] res_wr_data;
  input wire [LANE_W-1:0] res_rd_lane;
  output reg mac_res_valid;
  output reg [CHAN_W-1:0] mac_res_chan;
  output reg [TAG_W-1:0] mac_res_tag;
  output reg mac_res_replay;
  output reg mac_res_pass;
  output reg [REASON_W-1:0] mac_res_reason;
  output reg [FRESH_W-1:0] mac_res_fresh;
  output reg [FRESH_W-1:0] mac_res_ref;

  function [CHAN_W-1:0] lane_chan;
    input [LANE_W-1:0] lane;
    begin
      case (lane)
        5'd0, 5'd5, 5'd10, 5'd15: lane_chan = 3'd0;
        5'd1, 5'd6, 5'd11, 5'd16: lane_chan = 3'd1;
        5'd2, 5'd7, 5'd12, 5'd17: lane_chan = 3'd2;
        5'd3, 5'd8, 5'd13, 5'd18: lane_chan = 3'd3;
        default: lane_chan = 3'd4;
      endcase
    end
  endfunction

  // t0: result record of the lane whose block comes out next
  wire [RES_W-1:0] record_t1;

  cvy_ram_tp #(
      .DEPTH(NUM_LANE),
      .WIDTH(RES_W)
  ) u_record (
      .clk(clk),
      .rd_en(1'b1),
      .rd_addr(res_rd_lane),
      .rd_data(record_t1),
      .wr_en(res_wr_en),
      .wr_addr(res_wr_lane),
      .wr_data(res_wr_data)
  );

  // t1: masked difference over all 16 bytes, verdict
  wire finish;
  wire [TAG_W-1:0] tag_t1;
  wire replay_t1;
  wire [REASON_W-1:0] reason_t1;
  wire [MAC_LEN_W-1:0] mac_len_t1;
  wire [BLOCK_W-1:0] received_t1;
  wire [FRESH_W-1:0] fresh_t1;
  wire [FRESH_W-1:0] ref_t1;
  wire window_ok_t1;
  wire [BLOCK_W-1:0] mismatch_t1;
  wire pass_t1;

  assign finish = aes_out_valid & aes_out_tag[LANE_W] & ~aes_out_tag[LANE_W+1];
  assign {tag_t1, replay_t1, reason_t1, mac_len_t1, received_t1, fresh_t1, ref_t1, window_ok_t1} = record_t1;

  genvar b;

  generate
    for (b = 0; b < 16; b = b + 1) begin : g_compare
      assign mismatch_t1[8*b+:8] = (aes_out_block[BLOCK_W-1-8*b-:8] ^ received_t1[8*b+:8]) &
          {8{(b < mac_len_t1)}};
    end
  endgenerate

  assign pass_t1 = ~|mismatch_t1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_res_valid <= 1'b0;
    end else begin
      mac_res_valid <= finish;
    end
  end

  always @(posedge clk) begin
    mac_res_chan   <= lane_chan(aes_out_tag[LANE_W-1:0]);
    mac_res_tag    <= tag_t1;
    mac_res_replay <= replay_t1;
    mac_res_pass   <= pass_t1 & (reason_t1 == RSN_NONE);
    mac_res_fresh  <= fresh_t1;
    mac_res_ref    <= ref_t1;
    if (reason_t1 != RSN_NONE) begin
      mac_res_reason <= reason_t1;
    end else if (!window_ok_t1) begin
      mac_res_reason <= RSN_FRESHNESS;
    end else if (!pass_t1) begin
      mac_res_reason <= RSN_MAC;
    end else begin
      mac_res_reason <= RSN_NONE;
    end
  end

endmodule
