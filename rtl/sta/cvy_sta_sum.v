module cvy_sta_sum (
    clk,
    a_s3,
    b_s3,
    sum_s5
);

  `include "cvy_defs.vh"

  parameter CARRY_IN = 0;

  // Chunks of 16 bits are added for both carries in, and the carries are
  // resolved by selection in the next stage. Both sums are registered, so
  // no chunk ripples through more than 16 bits in one stage.
  localparam CHUNK_W = 16;
  localparam NUM_CHUNK = RATE_TIME_W / CHUNK_W;
  localparam [CHUNK_W:0] LOW_CARRY = CARRY_IN;
  localparam [CHUNK_W:0] ONE = 1;

  input wire clk;
  input wire [RATE_TIME_W-1:0] a_s3;
  input wire [RATE_TIME_W-1:0] b_s3;
  output wire [RATE_TIME_W-1:0] sum_s5;

  reg [RATE_TIME_W-1:0] a_s4;
  reg [RATE_TIME_W-1:0] b_s4;
  reg [CHUNK_W:0] low_s5;
  wire [NUM_CHUNK:1] carry_s5;
  wire unused_carry;

  always @(posedge clk) begin
    a_s4   <= a_s3;
    b_s4   <= b_s3;
    low_s5 <= {1'b0, a_s4[CHUNK_W-1:0]} + {1'b0, b_s4[CHUNK_W-1:0]} + LOW_CARRY;
  end

  assign sum_s5[CHUNK_W-1:0] = low_s5[CHUNK_W-1:0];
  assign carry_s5[1] = low_s5[CHUNK_W];
  assign unused_carry = carry_s5[NUM_CHUNK];

  genvar chunk;
  generate
    for (chunk = 1; chunk < NUM_CHUNK; chunk = chunk + 1) begin : g_chunk
      reg [CHUNK_W:0] plain_s5;
      reg [CHUNK_W:0] bumped_s5;

      always @(posedge clk) begin
        plain_s5 <= {1'b0, a_s4[chunk*CHUNK_W+:CHUNK_W]} + {1'b0, b_s4[chunk*CHUNK_W+:CHUNK_W]};
        bumped_s5 <= {1'b0, a_s4[chunk*CHUNK_W+:CHUNK_W]} + {1'b0, b_s4[chunk*CHUNK_W+:CHUNK_W]} +
            ONE;
      end

      assign sum_s5[chunk*CHUNK_W+:CHUNK_W] = carry_s5[chunk] ? bumped_s5[CHUNK_W-1:0] :
          plain_s5[CHUNK_W-1:0];
      assign carry_s5[chunk+1] = carry_s5[chunk] ? bumped_s5[CHUNK_W] : plain_s5[CHUNK_W];
    end
  endgenerate

endmodule
