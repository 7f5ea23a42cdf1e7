// exact-match row hashes, shared by the lookup and the hash helper register
function [10:0] cvy_hash0;
  input [40:0] key;
  reg [15:0] crc;
  reg feedback;
  integer bit_index;
  begin
    crc = 16'hffff;
    for (bit_index = 40; bit_index >= 0; bit_index = bit_index - 1) begin
      feedback = crc[15] ^ key[bit_index];
      crc = {crc[14:0], 1'b0} ^ (feedback ? 16'h1021 : 16'h0000);
    end
    cvy_hash0 = crc[10:0];
  end
endfunction

function [10:0] cvy_hash1;
  input [40:0] key;
  reg [15:0] crc;
  reg feedback;
  integer bit_index;
  begin
    crc = 16'h0000;
    for (bit_index = 40; bit_index >= 0; bit_index = bit_index - 1) begin
      feedback = crc[15] ^ key[bit_index];
      crc = {crc[14:0], 1'b0} ^ (feedback ? 16'h8005 : 16'h0000);
    end
    cvy_hash1 = crc[10:0];
  end
endfunction
