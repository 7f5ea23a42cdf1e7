module cvy_sta_state (
    clk,
    rst_n,
    init_done,
    op_valid_s3,
    op_cmd_s3,
    op_code_s3,
    op_index_s3,
    op_gen_s3,
    op_fresh_s3,
    op_time_s3,
    gen_ok_s5,
    value_s5
);

  `include "cvy_defs.vh"

  localparam [STATE_IDX_W-1:0] LAST_INDEX = NUM_STATE - 1;

  input wire clk;
  input wire rst_n;
  output reg init_done;
  input wire op_valid_s3;
  input wire op_cmd_s3;
  input wire [ST_OP_W-1:0] op_code_s3;
  input wire [STATE_IDX_W-1:0] op_index_s3;
  input wire [GEN_W-1:0] op_gen_s3;
  input wire [FRESH_W-1:0] op_fresh_s3;
  input wire [RATE_TIME_W-1:0] op_time_s3;
  output reg gen_ok_s5;
  output reg [STATE_W-1:0] value_s5;

  reg [STATE_IDX_W-1:0] sweep_index;

  reg valid_s4;
  reg init_s4;
  reg [STATE_IDX_W-1:0] index_s4;
  reg [GEN_W-1:0] gen_s4;
  reg [FRESH_W-1:0] fresh_s4;
  reg [RATE_TIME_W-1:0] time_s4;
  reg forward_s5_s4;
  reg forward_s6_s4;

  reg valid_s5;
  reg [STATE_IDX_W-1:0] index_s5;

  reg [STATE_W-1:0] value_s6;

  wire [STATE_W-1:0] ram_rdata_s4;
  wire [STATE_W-1:0] current_s4;
  wire [GEN_W-1:0] current_gen_s4;
  reg [STATE_W-1:0] next_s4;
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
      valid_s4 <= 1'b0;
      forward_s5_s4 <= 1'b0;
      forward_s6_s4 <= 1'b0;
    end else begin
      valid_s4 <= op_valid_s3;
      forward_s5_s4 <= valid_s4 && (index_s4 == op_index_s3);
      forward_s6_s4 <= valid_s5 && (index_s5 == op_index_s3);
    end
  end

  always @(posedge clk) begin
    init_s4  <= op_cmd_s3 && (op_code_s3 == ST_OP_INIT);
    index_s4 <= op_index_s3;
    gen_s4   <= op_gen_s3;
    fresh_s4 <= op_fresh_s3;
    time_s4  <= op_time_s3;
  end

  // modify stage
  assign current_s4 = forward_s5_s4 ? value_s5 : (forward_s6_s4 ? value_s6 : ram_rdata_s4);
  assign current_gen_s4 = current_s4[STATE_GEN_LSB+:GEN_W];

  always @(*) begin
    next_s4 = current_s4;
    if (init_s4) begin
      next_s4[STATE_FRESH_LSB+:FRESH_W] = fresh_s4;
      next_s4[STATE_TIME_LSB+:RATE_TIME_W] = time_s4;
      next_s4[STATE_GEN_LSB+:GEN_W] = current_gen_s4 + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
    end else begin
      valid_s5 <= valid_s4;
    end
  end

  always @(posedge clk) begin
    index_s5  <= index_s4;
    value_s5  <= next_s4;
    gen_ok_s5 <= (current_gen_s4 == gen_s4);
    value_s6  <= value_s5;
  end

  // write stage, shared with the sweep
  assign ram_wr_en   = valid_s5 || !init_done;
  assign ram_wr_addr = init_done ? index_s5 : sweep_index;
  assign ram_wr_data = init_done ? value_s5 : {STATE_W{1'b0}};

  cvy_ram_tp #(
      .DEPTH(NUM_STATE),
      .WIDTH(STATE_W)
  ) u_state_ram (
      .clk(clk),
      .rd_en(op_valid_s3),
      .rd_addr(op_index_s3),
      .rd_data(ram_rdata_s4),
      .wr_en(ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data)
  );

endmodule
