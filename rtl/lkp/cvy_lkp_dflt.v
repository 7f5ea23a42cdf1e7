module cvy_lkp_dflt (
    clk,
    rst_n,
    source_s1,
    type_s1,
    wr_en,
    wr_index,
    wr_valid,
    wr_action,
    rd_index,
    rd_valid,
    rd_action,
    df_valid_s5,
    df_action_s5
);

  `include "cvy_defs.vh"

  localparam [DEFAULT_IDX_W-1:0] TUNNEL_OFFSET = NUM_PORT - PORT_ETH0;

  input wire clk;
  input wire rst_n;
  input wire [PORT_W-1:0] source_s1;
  input wire [KEY_TYPE_W-1:0] type_s1;
  input wire wr_en;
  input wire [DEFAULT_IDX_W-1:0] wr_index;
  input wire wr_valid;
  input wire [ACT_W-1:0] wr_action;
  input wire [DEFAULT_IDX_W-1:0] rd_index;
  output reg rd_valid;
  output reg [ACT_W-1:0] rd_action;
  output reg df_valid_s5;
  output reg [ACT_W-1:0] df_action_s5;

  reg [NUM_DEFAULT-1:0] valid_q;
  reg [ACT_W-1:0] action_q[0:NUM_DEFAULT-1];

  wire tunnel_s1;
  wire in_range_s1;
  wire [DEFAULT_IDX_W-1:0] default_index_s1;
  wire [NUM_DEFAULT-1:0] select_s1;
  reg [NUM_DEFAULT-1:0] select_s2;
  reg [NUM_DEFAULT-1:0] select_s3;
  reg [NUM_DEFAULT-1:0] select_s4;
  reg [ACT_W-1:0] action_or_s4;

  integer or_index;

  // default index: source port, or 20 + port for a tunnel pdu
  assign tunnel_s1 = type_s1 == KEY_TYPE_CAN && source_s1 >= PORT_ETH0 && source_s1 < NUM_PORT;

  assign in_range_s1 = source_s1 < NUM_PORT;
  assign default_index_s1 = tunnel_s1 ? source_s1 + TUNNEL_OFFSET : source_s1;

  genvar entry;
  generate
    for (entry = 0; entry < NUM_DEFAULT; entry = entry + 1) begin : g_select
      localparam [DEFAULT_IDX_W-1:0] ENTRY_INDEX = entry;
      assign select_s1[entry] = in_range_s1 && default_index_s1 == ENTRY_INDEX;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_s2 <= {NUM_DEFAULT{1'b0}};
      select_s3 <= {NUM_DEFAULT{1'b0}};
      select_s4 <= {NUM_DEFAULT{1'b0}};
    end else begin
      select_s2 <= select_s1;
      select_s3 <= select_s2;
      select_s4 <= select_s3;
    end
  end

  // table, valid and action written in the same cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {NUM_DEFAULT{1'b0}};
    end else if (wr_en) begin
      valid_q[wr_index] <= wr_valid;
    end
  end

  always @(posedge clk) begin
    if (wr_en) begin
      action_q[wr_index] <= wr_action;
    end
  end

  always @* begin
    action_or_s4 = {ACT_W{1'b0}};
    for (or_index = 0; or_index < NUM_DEFAULT; or_index = or_index + 1) begin
      action_or_s4 = action_or_s4 | ({ACT_W{select_s4[or_index]}} & action_q[or_index]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      df_valid_s5 <= 1'b0;
    end else begin
      df_valid_s5 <= |(select_s4 & valid_q);
    end
  end

  always @(posedge clk) begin
    df_action_s5 <= action_or_s4;
  end

  // command read, zero past the last entry
  always @* begin
    if (rd_index < NUM_DEFAULT) begin
      rd_valid  = valid_q[rd_index];
      rd_action = action_q[rd_index];
    end else begin
      rd_valid  = 1'b0;
      rd_action = {ACT_W{1'b0}};
    end
  end

endmodule
