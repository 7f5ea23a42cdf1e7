module cvy_csr_count (
    clk,
    rst_n,
    inc,
    count
);

  parameter INC_W = 1;

  localparam CNT_W = 32;
  localparam LOW_W = 16;
  localparam HIGH_W = CNT_W - LOW_W;

  input wire clk;
  input wire rst_n;
  input wire [INC_W-1:0] inc;
  output wire [CNT_W-1:0] count;

  reg [LOW_W-1:0] low_q;
  reg [HIGH_W-1:0] high_q;
  reg carry_q;

  wire [LOW_W:0] low_sum;

  // The carry out of the low half reaches the high half one cycle later,
  // because a 32-bit add does not fit a cycle beside the rest of the path.
  // The count adds the carry in flight, so every read is exact.
  assign low_sum = {1'b0, low_q} + {{(LOW_W + 1 - INC_W) {1'b0}}, inc};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_q   <= {LOW_W{1'b0}};
      high_q  <= {HIGH_W{1'b0}};
      carry_q <= 1'b0;
    end else begin
      low_q   <= low_sum[LOW_W-1:0];
      carry_q <= low_sum[LOW_W];
      high_q  <= high_q + {{(HIGH_W - 1) {1'b0}}, carry_q};
    end
  end

  assign count = {high_q + {{(HIGH_W - 1) {1'b0}}, carry_q}, low_q};

endmodule
