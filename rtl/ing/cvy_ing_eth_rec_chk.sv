module cvy_ing_eth_rec_chk (
    clk,
    rst_n,
    beat_valid_s6,
    beat_index_s6,
    first_beat_s7,
    first_beat_stamp_s7,
    first_beat_frac_s7
);

  parameter int INDEX_W = 9;
  parameter int STAMP_COPIES = 5;

  input logic clk;
  input logic rst_n;
  input logic beat_valid_s6;
  input logic [INDEX_W-1:0] beat_index_s6;
  input logic first_beat_s7;
  input logic [STAMP_COPIES-1:0] first_beat_stamp_s7;
  input logic first_beat_frac_s7;

  logic [INDEX_W-1:0] index_s7;
  logic index_held;
  logic decode_s7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_held <= 1'b0;
    end else if (beat_valid_s6) begin
      index_held <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid_s6) begin
      index_s7 <= beat_index_s6;
    end
  end

  assign decode_s7 = (index_s7 == '0);

  first_beat_decode :
  assert property (@(posedge clk) disable iff (!rst_n) index_held |->
      first_beat_s7 == decode_s7 && first_beat_frac_s7 == decode_s7 &&
      first_beat_stamp_s7 == {STAMP_COPIES{decode_s7}})
  else $error("registered first beat differs from the decode of the beat index");

endmodule

bind cvy_ing_eth_rec cvy_ing_eth_rec_chk #(
    .INDEX_W(INDEX_W),
    .STAMP_COPIES(STAMP_COPIES)
) u_rec_chk (
    .clk(clk),
    .rst_n(rst_n),
    .beat_valid_s6(beat_valid_s6),
    .beat_index_s6(beat_index_s6),
    .first_beat_s7(first_beat_s7),
    .first_beat_stamp_s7(first_beat_stamp_s7),
    .first_beat_frac_s7(first_beat_frac_s7)
);
