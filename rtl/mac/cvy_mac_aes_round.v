module cvy_mac_aes_round (
    clk,
    rst_n,
    in_valid,
    in_state,
    in_key,
    in_tag,
    out_valid,
    out_state,
    out_key,
    out_tag
);

  parameter ROUND = 1;
  parameter TAG_W = 8;

  localparam BLOCK_W = 128;
  localparam WORD_W = 32;
  localparam NUM_BYTES = 16;
  localparam NUM_COLUMNS = 4;
  localparam NUM_ROUND = 10;
  localparam [NUM_ROUND*8-1:0] RCON_TABLE = 80'h36_1b_80_40_20_10_08_04_02_01;
  localparam [7:0] RCON = RCON_TABLE[(ROUND-1)*8+:8];
  localparam FINAL = (ROUND == NUM_ROUND);

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [BLOCK_W-1:0] in_state;
  input wire [BLOCK_W-1:0] in_key;
  input wire [TAG_W-1:0] in_tag;
  output wire out_valid;
  output wire [BLOCK_W-1:0] out_state;
  output wire [BLOCK_W-1:0] out_key;
  output wire [TAG_W-1:0] out_tag;

  // byte i of a block sits at bits [127-8i -: 8], four bytes to a column

  function [7:0] xtime;
    input [7:0] value;
    begin
      xtime = {value[6:0], 1'b0} ^ (value[7] ? 8'h1b : 8'h00);
    end
  endfunction

  function [WORD_W-1:0] mix_column;
    input [WORD_W-1:0] column;
    reg [7:0] b0;
    reg [7:0] b1;
    reg [7:0] b2;
    reg [7:0] b3;
    begin
      b0 = column[31:24];
      b1 = column[23:16];
      b2 = column[15:8];
      b3 = column[7:0];
      mix_column = {
        xtime(b0 ^ b1) ^ b1 ^ b2 ^ b3,
        xtime(b1 ^ b2) ^ b2 ^ b3 ^ b0,
        xtime(b2 ^ b3) ^ b3 ^ b0 ^ b1,
        xtime(b3 ^ b0) ^ b0 ^ b1 ^ b2
      };
    end
  endfunction

  reg valid_s1;
  reg [BLOCK_W-1:0] sub_s1;
  reg [BLOCK_W-1:0] key_s1;
  reg [WORD_W-1:0] temp_s1;
  reg [TAG_W-1:0] tag_s1;

  reg valid_s2;
  reg [BLOCK_W-1:0] state_s2;
  reg [BLOCK_W-1:0] key_s2;
  reg [TAG_W-1:0] tag_s2;

  wire [BLOCK_W-1:0] sub_bytes;
  wire [WORD_W-1:0] rot_word;
  wire [WORD_W-1:0] sub_word;
  wire [BLOCK_W-1:0] shifted;
  wire [BLOCK_W-1:0] mixed;
  wire [WORD_W-1:0] key_word0;
  wire [WORD_W-1:0] key_word1;
  wire [WORD_W-1:0] key_word2;
  wire [WORD_W-1:0] key_word3;
  wire [BLOCK_W-1:0] round_key;

  genvar i;

  // stage 1: sub bytes, sub word of the key schedule
  generate
    for (i = 0; i < NUM_BYTES; i = i + 1) begin : g_sub_bytes
      cvy_mac_sbox u_sbox (
          .in_byte (in_state[BLOCK_W-1-8*i-:8]),
          .out_byte(sub_bytes[BLOCK_W-1-8*i-:8])
      );
    end
  endgenerate

  assign rot_word = {in_key[23:0], in_key[31:24]};

  generate
    for (i = 0; i < NUM_COLUMNS; i = i + 1) begin : g_sub_word
      cvy_mac_sbox u_sbox (
          .in_byte (rot_word[WORD_W-1-8*i-:8]),
          .out_byte(sub_word[WORD_W-1-8*i-:8])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
    end
  end

  always @(posedge clk) begin
    sub_s1  <= sub_bytes;
    key_s1  <= in_key;
    temp_s1 <= sub_word ^ {RCON, 24'h000000};
    tag_s1  <= in_tag;
  end

  // stage 2: round key, shift rows, mix columns, add round key
  assign key_word0 = key_s1[127:96] ^ temp_s1;
  assign key_word1 = key_s1[95:64] ^ key_word0;
  assign key_word2 = key_s1[63:32] ^ key_word1;
  assign key_word3 = key_s1[31:0] ^ key_word2;
  assign round_key = {key_word0, key_word1, key_word2, key_word3};

  // byte (row r, column c) takes the byte of row r, column c + r
  generate
    for (i = 0; i < NUM_BYTES; i = i + 1) begin : g_shift_rows
      assign shifted[BLOCK_W-1-8*i-:8] = sub_s1[BLOCK_W-1-8*((i%4)+4*(((i/4)+(i%4))%4))-:8];
    end
  endgenerate

  generate
    for (i = 0; i < NUM_COLUMNS; i = i + 1) begin : g_mix_columns
      if (FINAL) begin : g_pass
        assign mixed[BLOCK_W-1-WORD_W*i-:WORD_W] = shifted[BLOCK_W-1-WORD_W*i-:WORD_W];
      end else begin : g_mix
        assign mixed[BLOCK_W-1-WORD_W*i-:WORD_W] = mix_column(shifted[BLOCK_W-1-WORD_W*i-:WORD_W]);
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always @(posedge clk) begin
    state_s2 <= mixed ^ round_key;
    key_s2   <= round_key;
    tag_s2   <= tag_s1;
  end

  assign out_valid = valid_s2;
  assign out_state = state_s2;
  assign out_key   = key_s2;
  assign out_tag   = tag_s2;

endmodule
