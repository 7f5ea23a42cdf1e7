module cvy_buf_fifo (
    clk,
    rst_n,
    push,
    push_data,
    pop,
    out_valid,
    out_data
);

  parameter DEPTH = 4096;
  parameter WIDTH = 12;

  localparam ADDR_W = $clog2(DEPTH);
  localparam COUNT_W = ADDR_W + 1;

  input wire clk;
  input wire rst_n;
  input wire push;
  input wire [WIDTH-1:0] push_data;
  input wire pop;
  output wire out_valid;
  output wire [WIDTH-1:0] out_data;

  reg [ADDR_W-1:0] wr_ptr;
  reg [ADDR_W-1:0] rd_ptr;
  reg [COUNT_W-1:0] ram_count;
  reg pushed;
  reg rd_pending;
  reg [2:0] slot_full;
  reg [WIDTH-1:0] slot0;
  reg [WIDTH-1:0] slot1;
  reg [WIDTH-1:0] slot2;
  wire [WIDTH-1:0] ram_rd_data;
  wire ram_some;
  wire ram_one;
  wire ram_ready;
  wire issue;
  wire take;
  wire [2:0] kept_full;
  wire [WIDTH-1:0] kept0;
  wire [WIDTH-1:0] kept1;

  // storage
  cvy_ram_tp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk(clk),
      .rd_en(issue),
      .rd_addr(rd_ptr),
      .rd_data(ram_rd_data),
      .wr_en(push),
      .wr_addr(wr_ptr),
      .wr_data(push_data)
  );

  // prefetch into three output slots; a read is issued only when its word
  // is certain to find a slot, counting the read still in flight
  //
  // ram_count is updated from the registered strobes pushed and rd_pending,
  // so it lags the RAM by one cycle and the issue test adds the last push
  // and read back in. This keeps the issue decision out of the carry chain.
  assign ram_some = (ram_count != {COUNT_W{1'b0}});
  assign ram_one = (ram_count == {{(COUNT_W - 1) {1'b0}}, 1'b1});
  assign ram_ready = pushed | (ram_some & ~(ram_one & rd_pending));
  assign issue = ram_ready & ~slot_full[2] & ~(slot_full[1] & rd_pending);
  assign take = pop & slot_full[0];

  assign kept_full = take ? {1'b0, slot_full[2:1]} : slot_full;
  assign kept0 = take ? slot1 : slot0;
  assign kept1 = take ? slot2 : slot1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {ADDR_W{1'b0}};
      rd_ptr <= {ADDR_W{1'b0}};
      ram_count <= {COUNT_W{1'b0}};
      pushed <= 1'b0;
      rd_pending <= 1'b0;
      slot_full <= 3'b000;
    end else begin
      if (push) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (issue) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      pushed <= push;
      if (pushed && !rd_pending) begin
        ram_count <= ram_count + 1'b1;
      end else if (!pushed && rd_pending) begin
        ram_count <= ram_count - 1'b1;
      end
      rd_pending <= issue;
      slot_full  <= rd_pending ? {kept_full[1:0], 1'b1} : kept_full;
    end
  end

  always @(posedge clk) begin
    slot0 <= (rd_pending && !kept_full[0]) ? ram_rd_data : kept0;
    slot1 <= (rd_pending && kept_full[0] && !kept_full[1]) ? ram_rd_data : kept1;
    if (rd_pending && kept_full[1]) begin
      slot2 <= ram_rd_data;
    end
  end

  assign out_valid = slot_full[0];
  assign out_data  = slot0;

endmodule
