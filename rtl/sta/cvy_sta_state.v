module cvy_sta_state (
    clk,
    rst_n,
    init_done,
    op_valid_s5,
    op_cmd_s5,
    op_code_s5,
    op_index_s5,
    op_gen_s5,
    op_fresh_s5,
    op_time_s5,
    op_rate_s5,
    op_start_s5,
    op_cost_s5,
    op_limit_s5,
    op_ceiling_s5,
    op_restart_s5,
    op_sec_s5,
    op_mac_pass_s5,
    op_cand_s5,
    op_cand_prev_s5,
    op_high_mask_s5,
    op_low_mask_s5,
    op_floor_s5,
    op_live_s6,
    gen_ok_s7,
    rate_pass_s7,
    stand_s7,
    fresh_ok_s7,
    value_s7
);

  `include "cvy_defs.vh"

  localparam [STATE_IDX_W-1:0] LAST_INDEX = NUM_STATE - 1;
  localparam START_W = RATE_TIME_W;
  localparam PROD_W = LEN_W + RATE_COST_W;
  localparam LOW_W = 32;
  localparam FLOOR_W = WINDOW_W + 2;

  input wire clk;
  input wire rst_n;
  output reg init_done;
  input wire op_valid_s5;
  input wire op_cmd_s5;
  input wire [ST_OP_W-1:0] op_code_s5;
  input wire [STATE_IDX_W-1:0] op_index_s5;
  input wire [GEN_W-1:0] op_gen_s5;
  input wire [FRESH_W-1:0] op_fresh_s5;
  input wire [RATE_TIME_W-1:0] op_time_s5;
  input wire op_rate_s5;
  input wire [START_W-1:0] op_start_s5;
  input wire [PROD_W-1:0] op_cost_s5;
  input wire [RATE_TIME_W-1:0] op_limit_s5;
  input wire [RATE_TIME_W-1:0] op_ceiling_s5;
  input wire [RATE_TIME_W-1:0] op_restart_s5;
  input wire op_sec_s5;
  input wire op_mac_pass_s5;
  input wire [FRESH_W-1:0] op_cand_s5;
  input wire [FRESH_W-1:0] op_cand_prev_s5;
  input wire [FRESH_W-1:0] op_high_mask_s5;
  input wire [LOW_W-1:0] op_low_mask_s5;
  input wire [FLOOR_W-1:0] op_floor_s5;
  input wire op_live_s6;
  output reg gen_ok_s7;
  output reg rate_pass_s7;
  output reg stand_s7;
  output reg fresh_ok_s7;
  output reg [STATE_W-1:0] value_s7;

  reg [STATE_IDX_W-1:0] sweep_index;

  reg valid_s6;
  reg init_s6;
  reg [STATE_IDX_W-1:0] index_s6;
  reg [GEN_W-1:0] gen_s6;
  reg [FRESH_W-1:0] fresh_s6;
  reg [RATE_TIME_W-1:0] time_s6;
  reg rate_s6;
  reg [START_W-1:0] start_s6;
  reg [PROD_W-1:0] cost_s6;
  reg [RATE_TIME_W-1:0] limit_s6;
  reg [RATE_TIME_W-1:0] ceiling_s6;
  reg [RATE_TIME_W-1:0] restart_s6;
  reg sec_s6;
  reg mac_pass_s6;
  reg [FRESH_W-1:0] cand_s6;
  reg [FRESH_W-1:0] cand_prev_s6;
  reg [FRESH_W-1:0] high_mask_s6;
  reg [LOW_W-1:0] low_mask_s6;
  reg [LOW_W-1:0] cand_bits_s6;
  reg [FLOOR_W-1:0] floor_s6;
  reg forward_s7_s6;
  reg forward_s8_s6;

  reg valid_s7;
  reg [STATE_IDX_W-1:0] index_s7;

  reg [STATE_W-1:0] value_s8;

  wire [STATE_W-1:0] ram_rdata_s6;
  wire [STATE_W-1:0] current_s6;
  wire [GEN_W-1:0] current_gen_s6;
  wire gen_ok_s6;
  wire [RATE_TIME_W-1:0] stored_s6;
  wire [RATE_TIME_W-1:0] above_ceiling_s6;
  wire [RATE_TIME_W-1:0] above_limit_s6;
  wire [RATE_TIME_W-1:0] above_start_s6;
  wire idle_s6;
  wire within_s6;
  wire late_s6;
  wire pass_s6;
  wire [RATE_TIME_W-1:0] advance_s6;
  wire [RATE_TIME_W-1:0] rate_next_s6;
  wire rate_write_s6;
  wire [FRESH_W-1:0] stored_fresh_s6;
  wire same_high_s6;
  wire prev_high_s6;
  wire bits_below_s6;
  wire stand_s6;
  wire [FLOOR_W-1:0] above_floor_s6;
  wire fresh_ok_s6;
  wire sec_ok_s6;
  wire fresh_write_s6;
  reg [STATE_W-1:0] next_s6;
  wire ram_wr_en;
  wire [STATE_IDX_W-1:0] ram_wr_addr;
  wire [STATE_W-1:0] ram_wr_data;

  // zero sweep after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_index <= {STATE_IDX_W{1'b0}};
      init_done   <= 1'b0;
    end else if (!init_done) begin
      sweep_index <= sweep_index + 1'b1;
      if (sweep_index == LAST_INDEX) begin
        init_done <= 1'b1;
      end
    end
  end

  // read stage. An operation still in modify or write when this one reads
  // has not reached the ram yet, so its value is forwarded.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6 <= 1'b0;
      forward_s7_s6 <= 1'b0;
      forward_s8_s6 <= 1'b0;
    end else begin
      valid_s6 <= op_valid_s5;
      forward_s7_s6 <= valid_s6 && (index_s6 == op_index_s5);
      forward_s8_s6 <= valid_s7 && (index_s7 == op_index_s5);
    end
  end

  always @(posedge clk) begin
    init_s6 <= op_cmd_s5 && (op_code_s5 == ST_OP_INIT);
    index_s6 <= op_index_s5;
    gen_s6 <= op_gen_s5;
    fresh_s6 <= op_fresh_s5;
    time_s6 <= op_time_s5;
    rate_s6 <= op_valid_s5 && !op_cmd_s5 && op_rate_s5;
    start_s6 <= op_start_s5;
    cost_s6 <= op_cost_s5;
    limit_s6 <= op_limit_s5;
    ceiling_s6 <= op_ceiling_s5;
    restart_s6 <= op_restart_s5;
    sec_s6 <= op_valid_s5 && !op_cmd_s5 && op_sec_s5;
    mac_pass_s6 <= op_mac_pass_s5;
    cand_s6 <= op_cand_s5;
    cand_prev_s6 <= op_cand_prev_s5;
    high_mask_s6 <= op_high_mask_s5;
    low_mask_s6 <= op_low_mask_s5;
    cand_bits_s6 <= op_cand_s5[LOW_W-1:0] & op_low_mask_s5;
    floor_s6 <= op_floor_s5;
  end

  // modify stage
  assign current_s6 = forward_s7_s6 ? value_s7 : (forward_s8_s6 ? value_s8 : ram_rdata_s6);
  assign current_gen_s6 = current_s6[STATE_GEN_LSB+:GEN_W];
  assign gen_ok_s6 = (current_gen_s6 == gen_s6);

  // rate check on the stored time, every difference taken modulo 2^64 as signed
  assign stored_s6 = current_s6[STATE_TIME_LSB+:RATE_TIME_W];
  assign above_ceiling_s6 = stored_s6 - ceiling_s6;
  assign above_limit_s6 = stored_s6 - limit_s6;
  assign above_start_s6 = stored_s6 - start_s6;
  assign idle_s6 = !above_ceiling_s6[RATE_TIME_W-1] && (stored_s6 != ceiling_s6);
  assign within_s6 = above_limit_s6[RATE_TIME_W-1] || (stored_s6 == limit_s6);
  assign late_s6 = above_start_s6[RATE_TIME_W-1];
  assign pass_s6 = idle_s6 || within_s6;

  assign advance_s6 = stored_s6 + {{(RATE_TIME_W - PROD_W) {1'b0}}, cost_s6};
  assign rate_next_s6 = (idle_s6 || late_s6) ? restart_s6 : advance_s6;

  // The MAC result stands when V - 2^F <= L < V. The bits of L above F then
  // equal those of V when L's low bits are below the received bits, and
  // those of V - 2^F otherwise.
  assign stored_fresh_s6 = current_s6[STATE_FRESH_LSB+:FRESH_W];
  assign same_high_s6 = ~|((stored_fresh_s6 ^ cand_s6) & high_mask_s6);
  assign prev_high_s6 = ~|((stored_fresh_s6 ^ cand_prev_s6) & high_mask_s6);
  assign bits_below_s6 = (stored_fresh_s6[LOW_W-1:0] & low_mask_s6) < cand_bits_s6;
  assign stand_s6 = bits_below_s6 ? same_high_s6 : prev_high_s6;

  // Once the result stands, V - L is at most 2^32, so the window check is
  // the sign of L - (V - window) over the low 34 bits.
  assign above_floor_s6 = stored_fresh_s6[FLOOR_W-1:0] - floor_s6;
  assign fresh_ok_s6 = !above_floor_s6[FLOOR_W-1];

  assign sec_ok_s6 = !sec_s6 || (stand_s6 && fresh_ok_s6 && mac_pass_s6);
  assign rate_write_s6 = rate_s6 && gen_ok_s6 && pass_s6 && sec_ok_s6 && op_live_s6;
  assign fresh_write_s6 = sec_s6 && gen_ok_s6 && sec_ok_s6 && (!rate_s6 || pass_s6) && op_live_s6;

  always @(*) begin
    next_s6 = current_s6;
    if (init_s6) begin
      next_s6[STATE_FRESH_LSB+:FRESH_W] = fresh_s6;
      next_s6[STATE_TIME_LSB+:RATE_TIME_W] = time_s6;
      next_s6[STATE_GEN_LSB+:GEN_W] = current_gen_s6 + 1'b1;
    end else begin
      if (rate_write_s6) begin
        next_s6[STATE_TIME_LSB+:RATE_TIME_W] = rate_next_s6;
      end
      if (fresh_write_s6) begin
        next_s6[STATE_FRESH_LSB+:FRESH_W] = cand_s6;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s7 <= 1'b0;
    end else begin
      valid_s7 <= valid_s6;
    end
  end

  always @(posedge clk) begin
    index_s7 <= index_s6;
    value_s7 <= next_s6;
    gen_ok_s7 <= gen_ok_s6;
    rate_pass_s7 <= pass_s6;
    stand_s7 <= stand_s6;
    fresh_ok_s7 <= fresh_ok_s6;
    value_s8 <= value_s7;
  end

  // write stage, shared with the sweep
  assign ram_wr_en   = valid_s7 || !init_done;
  assign ram_wr_addr = init_done ? index_s7 : sweep_index;
  assign ram_wr_data = init_done ? value_s7 : {STATE_W{1'b0}};

  cvy_ram_tp #(
      .DEPTH(NUM_STATE),
      .WIDTH(STATE_W)
  ) u_state_ram (
      .clk(clk),
      .rd_en(op_valid_s5),
      .rd_addr(op_index_s5),
      .rd_data(ram_rdata_s6),
      .wr_en(ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data)
  );

endmodule
