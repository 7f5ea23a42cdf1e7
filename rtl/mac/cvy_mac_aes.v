module cvy_mac_aes (
    clk,
    rst_n,
    in_valid,
    in_state,
    in_key,
    in_tag,
    out_valid,
    out_block,
    out_tag
);

  parameter TAG_W = 8;

  localparam BLOCK_W = 128;
  localparam NUM_ROUND = 10;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [BLOCK_W-1:0] in_state;
  input wire [BLOCK_W-1:0] in_key;
  input wire [TAG_W-1:0] in_tag;
  output wire out_valid;
  output wire [BLOCK_W-1:0] out_block;
  output wire [TAG_W-1:0] out_tag;

  // index r holds the input of round r + 1
  wire round_valid[0:NUM_ROUND];
  wire [BLOCK_W-1:0] round_state[0:NUM_ROUND];
  wire [BLOCK_W-1:0] round_key[0:NUM_ROUND];
  wire [TAG_W-1:0] round_tag[0:NUM_ROUND];

  genvar r;

  // The first round key is added by the caller in its own register stage, so
  // the key and operation selects stay off the first S-boxes.
  assign round_state[0] = in_state;
  assign round_valid[0] = in_valid;
  assign round_key[0]   = in_key;
  assign round_tag[0]   = in_tag;

  generate
    for (r = 1; r <= NUM_ROUND; r = r + 1) begin : g_round
      cvy_mac_aes_round #(
          .ROUND(r),
          .TAG_W(TAG_W)
      ) u_round (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(round_valid[r-1]),
          .in_state(round_state[r-1]),
          .in_key(round_key[r-1]),
          .in_tag(round_tag[r-1]),
          .out_valid(round_valid[r]),
          .out_state(round_state[r]),
          .out_key(round_key[r]),
          .out_tag(round_tag[r])
      );
    end
  endgenerate

  assign out_valid = round_valid[NUM_ROUND];
  assign out_block = round_state[NUM_ROUND];
  assign out_tag   = round_tag[NUM_ROUND];

endmodule
