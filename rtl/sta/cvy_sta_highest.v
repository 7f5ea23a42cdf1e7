module cvy_sta_highest (
    vec,
    index
);

  input wire [63:0] vec;
  output reg [5:0] index;

  reg [7:0] any;
  reg [2:0] low[0:7];
  reg [2:0] top;
  integer group;
  integer bit_index;

  // eight groups of eight
  always @(*) begin
    top = 3'd0;
    for (group = 0; group < 8; group = group + 1) begin
      any[group] = |vec[group*8+:8];
      low[group] = 3'd0;
      for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
        if (vec[group*8+bit_index]) begin
          low[group] = bit_index[2:0];
        end
      end
      if (any[group]) begin
        top = group[2:0];
      end
    end
    index = {top, low[top]};
  end

endmodule
