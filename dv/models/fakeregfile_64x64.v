module fakeregfile_64x64 (
    rclk,
    ren_in,
    raddr_in,
    rdata_out,
    wclk,
    wen_in,
    waddr_in,
    wdata_in,
    wmask_in
);

  input wire rclk;
  input wire ren_in;
  input wire [5:0] raddr_in;
  output reg [63:0] rdata_out;
  input wire wclk;
  input wire wen_in;
  input wire [5:0] waddr_in;
  input wire [63:0] wdata_in;
  input wire [63:0] wmask_in;

  reg [63:0] mem[0:63];

  // a read of the word written on the same edge returns the old word
  always @(posedge wclk) begin
    if (wen_in === 1'b1) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end else if (wen_in !== 1'b0) begin
      mem[waddr_in] <= {64{1'bx}};
    end
  end

  always @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      rdata_out <= mem[raddr_in];
    end else if (ren_in !== 1'b0) begin
      rdata_out <= {64{1'bx}};
    end
  end

endmodule
