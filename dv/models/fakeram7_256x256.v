module fakeram7_256x256 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  input wire clk;
  input wire ce_in;
  input wire we_in;
  input wire [7:0] addr_in;
  input wire [255:0] wd_in;
  output reg [255:0] rd_out;

  reg [255:0] mem[0:255];

  // a write leaves rd_out unchanged
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= mem[addr_in];
    end else if (ce_in !== 1'b0) begin
      // unknown controls lose the word and the output
      mem[addr_in] <= {256{1'bx}};
      rd_out <= {256{1'bx}};
    end
  end

endmodule
