module cvy_sta_rate (
    clk,
    cfg_rate_mode,
    cfg_rate_cost,
    cfg_rate_burst,
    prof_s2,
    len_s2,
    start_s2,
    rate_on_s4,
    over_s4,
    start_s4,
    cost_s4,
    limit_s4,
    ceiling_s4,
    restart_s4
);

  `include "cvy_defs.vh"

  localparam START_W = TIME_W - FRAC_W;
  localparam PROD_W = LEN_W + RATE_COST_W;
  localparam TAU_W = RATE_BURST_W + FRAC_W;
  localparam OVER_W = TAU_W + 2;
  localparam [LEN_W-1:0] ONE_UNIT = 1;

  input wire clk;
  input wire [NUM_PROF*RATE_MODE_W-1:0] cfg_rate_mode;
  input wire [NUM_PROF*RATE_COST_W-1:0] cfg_rate_cost;
  input wire [NUM_PROF*RATE_BURST_W-1:0] cfg_rate_burst;
  input wire [PROF_W-1:0] prof_s2;
  input wire [LEN_W-1:0] len_s2;
  input wire [START_W-1:0] start_s2;
  output reg rate_on_s4;
  output wire over_s4;
  output reg [START_W-1:0] start_s4;
  output wire [PROD_W-1:0] cost_s4;
  output wire [RATE_TIME_W-1:0] limit_s4;
  output reg [RATE_TIME_W-1:0] ceiling_s4;
  output wire [RATE_TIME_W-1:0] restart_s4;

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
  wire [RATE_TIME_W-1:0] time_s3;
  reg [PROD_W-1:0] rows_s3[0:LEN_W-1];
  reg [PROD_W-1:0] level1_s3[0:7];
  reg [PROD_W-1:0] level2_s3[0:5];
  reg [PROD_W-1:0] level3_s3[0:3];
  reg [PROD_W-1:0] level4_s3[0:2];
  wire [PROD_W-1:0] sum_s3;
  wire [PROD_W-1:0] carry_s3;

  // sums
  reg [PROD_W-1:0] sum_s4;
  reg [PROD_W-1:0] carry_s4;
  reg [TAU_W-1:0] tau_s4;
  wire [OVER_W-1:0] spare_s4;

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
  assign time_s3  = {start_s3, {FRAC_W{1'b0}}};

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

  assign sum_s3   = csa_sum(level4_s3[0], level4_s3[1], level4_s3[2]);
  assign carry_s3 = csa_carry(level4_s3[0], level4_s3[1], level4_s3[2]);

  always @(posedge clk) begin
    rate_on_s4 <= (mode_s3 != RATE_OFF);
    start_s4 <= start_s3;
    tau_s4 <= tau_s3;
    ceiling_s4 <= time_s3 + {{(RATE_TIME_W - TAU_W) {1'b0}}, tau_s3};
    sum_s4 <= sum_s3;
    carry_s4 <= carry_s3;
  end

  // every sum that does not need the stored time
  assign cost_s4 = sum_s4 + carry_s4;
  assign limit_s4 = ceiling_s4 - {{(RATE_TIME_W - PROD_W) {1'b0}}, sum_s4} -
      {{(RATE_TIME_W - PROD_W) {1'b0}}, carry_s4};
  assign restart_s4 = {start_s4, {FRAC_W{1'b0}}} + {{(RATE_TIME_W - PROD_W) {1'b0}}, sum_s4} +
      {{(RATE_TIME_W - PROD_W) {1'b0}}, carry_s4};
  assign spare_s4 = {2'b00, tau_s4} - {{(OVER_W - PROD_W) {1'b0}}, sum_s4} -
      {{(OVER_W - PROD_W) {1'b0}}, carry_s4};
  assign over_s4 = spare_s4[OVER_W-1];

endmodule
