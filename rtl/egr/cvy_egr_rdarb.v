module cvy_egr_rdarb (
    clk,
    rst_n,
    req_valid,
    req_ready,
    req_data,
    out_valid,
    out_ready,
    out_data,
    out_index
);

  parameter NUM = 20;
  parameter WIDTH = 12;
  parameter INDEX_W = 5;

  input wire clk;
  input wire rst_n;
  input wire [NUM-1:0] req_valid;
  output wire [NUM-1:0] req_ready;
  input wire [NUM*WIDTH-1:0] req_data;
  output reg out_valid;
  input wire out_ready;
  output reg [WIDTH-1:0] out_data;
  output reg [INDEX_W-1:0] out_index;

  // requesters above the last grant go first
  reg [NUM-1:0] upper_mask;

  reg [NUM-1:0] grant;
  reg [WIDTH-1:0] grant_data;
  reg [INDEX_W-1:0] grant_index;
  reg [NUM-1:0] grant_upper;

  wire [NUM-1:0] upper_valid;
  wire load;
  integer i;

  assign upper_valid = req_valid & upper_mask;
  assign load = (|req_valid) && (!out_valid || out_ready);

  // first requester in the upper set, else the first of all
  always @* begin
    grant = {NUM{1'b0}};
    for (i = NUM - 1; i >= 0; i = i - 1) begin
      if (upper_valid != {NUM{1'b0}}) begin
        if (upper_valid[i]) begin
          grant = {NUM{1'b0}};
          grant[i] = 1'b1;
        end
      end else if (req_valid[i]) begin
        grant = {NUM{1'b0}};
        grant[i] = 1'b1;
      end
    end
  end

  always @* begin
    grant_data  = {WIDTH{1'b0}};
    grant_index = {INDEX_W{1'b0}};
    grant_upper = {NUM{1'b0}};
    for (i = 0; i < NUM; i = i + 1) begin
      if (grant[i]) begin
        grant_data  = grant_data | req_data[i*WIDTH+:WIDTH];
        grant_index = grant_index | i[INDEX_W-1:0];
      end
      if (i > 0) begin
        grant_upper[i] = grant_upper[i-1] | grant[i-1];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      out_data   <= {WIDTH{1'b0}};
      out_index  <= {INDEX_W{1'b0}};
      upper_mask <= {NUM{1'b0}};
    end else begin
      if (load) begin
        out_valid  <= 1'b1;
        out_data   <= grant_data;
        out_index  <= grant_index;
        upper_mask <= grant_upper;
      end else if (out_ready) begin
        out_valid <= 1'b0;
      end
    end
  end

  assign req_ready = grant & {NUM{load}};

endmodule
