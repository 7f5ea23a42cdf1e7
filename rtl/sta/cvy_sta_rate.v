module cvy_sta_rate (
    clk,
    cfg_rate_mode,
    cfg_rate_cost,
    cfg_rate_burst,
    prof_s2,
    len_s2,
    start_s2,
    rate_on_s5,
    over_s5,
    start_s5,
    cost_s5,
    limit_s5,
    ceiling_s5,
    restart_s5
);

  `include "cvy_defs.vh"

  localparam START_W = RATE_TIME_W;
  localparam PROD_W = LEN_W + RATE_COST_W;
  localparam TAU_W = RATE_BURST_W + FRAC_W;
  localparam [LEN_W-1:0] ONE_UNIT = 1;
  localparam [RATE_TIME_W-1:0] LOW_ONE = 1;

  input wire clk;
  input wire [NUM_PROF*RATE_MODE_W-1:0] cfg_rate_mode;
  input wire [NUM_PROF*RATE_COST_W-1:0] cfg_rate_cost;
  input wire [NUM_PROF*RATE_BURST_W-1:0] cfg_rate_burst;
  input wire [PROF_W-1:0] prof_s2;
  input wire [LEN_W-1:0] len_s2;
  input wire [START_W-1:0] start_s2;
  output reg rate_on_s5;
  output wire over_s5;
  output reg [START_W-1:0] start_s5;
  output wire [PROD_W-1:0] cost_s5;
  output wire [RATE_TIME_W-1:0] limit_s5;
  output wire [RATE_TIME_W-1:0] ceiling_s5;
  output wire [RATE_TIME_W-1:0] restart_s5;

  integer row;

  // profile select
  wire [RATE_MODE_W-1:0] mode_s2;
  wire [RATE_COST_W-1:0] unit_cost_s2;
  wire [RATE_BURST_W-1:0] burst_s2;
  reg [RATE_MODE_W-1:0] mode_s3;
  reg [RATE_COST_W-1:0] unit_cost_s3;
  reg [TAU_W-1:0] tau_s3;
  reg [LEN_W-1:0] len_s3;
  reg [START_W-1:0] start_s3;

  // cost product in carry-save form
  wire [LEN_W-1:0] count_s3;
  reg [PROD_W-1:0] rows_s3[0:LEN_W-1];
  reg [PROD_W-1:0] level1_s3[0:7];
  reg [PROD_W-1:0] level2_s3[0:5];
  reg [PROD_W-1:0] level3_s3[0:3];
  reg [PROD_W-1:0] level4_s3[0:2];
  wire [PROD_W-1:0] sum_s3;
  wire [PROD_W-1:0] carry_s3;

  // every result as two rows
  wire [RATE_TIME_W-1:0] time_s3;
  wire [RATE_TIME_W-1:0] tau_wide_s3;
  wire [RATE_TIME_W-1:0] sum_wide_s3;
  wire [RATE_TIME_W-1:0] carry_wide_s3;
  wire [RATE_TIME_W-1:0] restart_a_s3;
  wire [RATE_TIME_W-1:0] restart_b_s3;
  wire [RATE_TIME_W-1:0] spare_a_s3;
  wire [RATE_TIME_W-1:0] spare_b_s3;
  wire [RATE_TIME_W-1:0] limit_a_s3;
  wire [RATE_TIME_W-1:0] limit_b_s3;

  reg rate_on_s4;
  reg [START_W-1:0] start_s4;
  wire [RATE_TIME_W-1:0] cost_wide_s5;
  wire [RATE_TIME_W-1:0] spare_s5;
  wire unused_sum_bits;

  function automatic [PROD_W-1:0] csa_sum;
    input [PROD_W-1:0] a;
    input [PROD_W-1:0] b;
    input [PROD_W-1:0] c;
    begin
      csa_sum = a ^ b ^ c;
    end
  endfunction

  // the rows never add up past PROD_W bits, so the carry out of the top is zero
  function automatic [PROD_W-1:0] csa_carry;
    input [PROD_W-1:0] a;
    input [PROD_W-1:0] b;
    input [PROD_W-1:0] c;
    begin
      csa_carry = ((a & b) | (a & c) | (b & c)) << 1;
    end
  endfunction

  // the same at full width, where sums wrap modulo 2^64
  function automatic [RATE_TIME_W-1:0] wide_sum;
    input [RATE_TIME_W-1:0] a;
    input [RATE_TIME_W-1:0] b;
    input [RATE_TIME_W-1:0] c;
    begin
      wide_sum = a ^ b ^ c;
    end
  endfunction

  function automatic [RATE_TIME_W-1:0] wide_carry;
    input [RATE_TIME_W-1:0] a;
    input [RATE_TIME_W-1:0] b;
    input [RATE_TIME_W-1:0] c;
    begin
      wide_carry = ((a & b) | (a & c) | (b & c)) << 1;
    end
  endfunction

  assign mode_s2 = cfg_rate_mode[prof_s2*RATE_MODE_W+:RATE_MODE_W];
  assign unit_cost_s2 = cfg_rate_cost[prof_s2*RATE_COST_W+:RATE_COST_W];
  assign burst_s2 = cfg_rate_burst[prof_s2*RATE_BURST_W+:RATE_BURST_W];

  // the interval mode is a bucket whose burst equals its cost
  always @(posedge clk) begin
    mode_s3 <= mode_s2;
    unit_cost_s3 <= unit_cost_s2;
    tau_s3 <= (mode_s2 == RATE_INTERVAL) ? {{FRAC_W{1'b0}}, unit_cost_s2} :
        {burst_s2, {FRAC_W{1'b0}}};
    len_s3 <= len_s2;
    start_s3 <= start_s2;
  end

  // cost is length times the unit cost for a byte bucket, else the unit cost
  assign count_s3 = (mode_s3 == RATE_BUCKET_BYTES) ? len_s3 : ONE_UNIT;

  // eleven partial products reduced to two rows
  always @(*) begin
    for (row = 0; row < LEN_W; row = row + 1) begin
      rows_s3[row] = count_s3[row] ? ({{LEN_W{1'b0}}, unit_cost_s3} << row) : {PROD_W{1'b0}};
    end
    for (row = 0; row < 3; row = row + 1) begin
      level1_s3[2*row]   = csa_sum(rows_s3[3*row], rows_s3[3*row+1], rows_s3[3*row+2]);
      level1_s3[2*row+1] = csa_carry(rows_s3[3*row], rows_s3[3*row+1], rows_s3[3*row+2]);
    end
    level1_s3[6] = rows_s3[9];
    level1_s3[7] = rows_s3[10];
    for (row = 0; row < 2; row = row + 1) begin
      level2_s3[2*row]   = csa_sum(level1_s3[3*row], level1_s3[3*row+1], level1_s3[3*row+2]);
      level2_s3[2*row+1] = csa_carry(level1_s3[3*row], level1_s3[3*row+1], level1_s3[3*row+2]);
    end
    level2_s3[4] = level1_s3[6];
    level2_s3[5] = level1_s3[7];
    for (row = 0; row < 2; row = row + 1) begin
      level3_s3[2*row]   = csa_sum(level2_s3[3*row], level2_s3[3*row+1], level2_s3[3*row+2]);
      level3_s3[2*row+1] = csa_carry(level2_s3[3*row], level2_s3[3*row+1], level2_s3[3*row+2]);
    end
    level4_s3[0] = csa_sum(level3_s3[0], level3_s3[1], level3_s3[2]);
    level4_s3[1] = csa_carry(level3_s3[0], level3_s3[1], level3_s3[2]);
    level4_s3[2] = level3_s3[3];
  end

  assign sum_s3 = csa_sum(level4_s3[0], level4_s3[1], level4_s3[2]);
  assign carry_s3 = csa_carry(level4_s3[0], level4_s3[1], level4_s3[2]);

  // Each result is t + tau - c, t + c or tau - c, reduced here to two rows
  // and added over the next two stages. The negation uses -x = ~x + 1, and
  // the two ones go into the free low bit of a carry row or the carry in.
  assign time_s3 = start_s3;
  assign tau_wide_s3 = {{(RATE_TIME_W - TAU_W) {1'b0}}, tau_s3};
  assign sum_wide_s3 = {{(RATE_TIME_W - PROD_W) {1'b0}}, sum_s3};
  assign carry_wide_s3 = {{(RATE_TIME_W - PROD_W) {1'b0}}, carry_s3};

  assign restart_a_s3 = wide_sum(time_s3, sum_wide_s3, carry_wide_s3);
  assign restart_b_s3 = wide_carry(time_s3, sum_wide_s3, carry_wide_s3);
  assign spare_a_s3 = wide_sum(tau_wide_s3, ~sum_wide_s3, ~carry_wide_s3);
  assign spare_b_s3 = wide_carry(tau_wide_s3, ~sum_wide_s3, ~carry_wide_s3) | LOW_ONE;
  assign limit_a_s3 = wide_sum(time_s3, spare_a_s3, spare_b_s3);
  assign limit_b_s3 = wide_carry(time_s3, spare_a_s3, spare_b_s3) | LOW_ONE;

  cvy_sta_sum u_cost (
      .clk(clk),
      .a_s3(sum_wide_s3),
      .b_s3(carry_wide_s3),
      .sum_s5(cost_wide_s5)
  );

  cvy_sta_sum u_restart (
      .clk(clk),
      .a_s3(restart_a_s3),
      .b_s3(restart_b_s3),
      .sum_s5(restart_s5)
  );

  cvy_sta_sum u_limit (
      .clk(clk),
      .a_s3(limit_a_s3),
      .b_s3(limit_b_s3),
      .sum_s5(limit_s5)
  );

  cvy_sta_sum u_ceiling (
      .clk(clk),
      .a_s3(time_s3),
      .b_s3(tau_wide_s3),
      .sum_s5(ceiling_s5)
  );

  cvy_sta_sum #(
      .CARRY_IN(1)
  ) u_spare (
      .clk(clk),
      .a_s3(spare_a_s3),
      .b_s3(spare_b_s3),
      .sum_s5(spare_s5)
  );

  always @(posedge clk) begin
    rate_on_s4 <= (mode_s3 != RATE_OFF);
    rate_on_s5 <= rate_on_s4;
    start_s4   <= start_s3;
    start_s5   <= start_s4;
  end

  // the product never reaches bit PROD_W, and tau - c is negative when the
  // cost exceeds the burst
  assign cost_s5 = cost_wide_s5[PROD_W-1:0];
  assign over_s5 = spare_s5[RATE_TIME_W-1];
  assign unused_sum_bits = ^{cost_wide_s5[RATE_TIME_W-1:PROD_W], spare_s5[RATE_TIME_W-2:0]};

endmodule
