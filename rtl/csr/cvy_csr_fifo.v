module cvy_csr_fifo (
    clk,
    rst_n,
    push,
    push_data,
    pop,
    head,
    empty,
    full
);

  parameter DEPTH = 4;
  parameter WIDTH = 8;

  localparam ADDR_W = $clog2(DEPTH);
  localparam COUNT_W = ADDR_W + 1;

  input wire clk;
  input wire rst_n;
  input wire push;
  input wire [WIDTH-1:0] push_data;
  input wire pop;
  output wire [WIDTH-1:0] head;
  output wire empty;
  output wire full;

  reg [WIDTH-1:0] slot[0:DEPTH-1];
  reg [ADDR_W-1:0] wr_ptr;
  reg [ADDR_W-1:0] rd_ptr;
  reg [COUNT_W-1:0] count;

  assign head  = slot[rd_ptr];
  assign empty = count == {COUNT_W{1'b0}};
  assign full  = count == DEPTH[COUNT_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {ADDR_W{1'b0}};
      rd_ptr <= {ADDR_W{1'b0}};
      count  <= {COUNT_W{1'b0}};
    end else begin
      if (push) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (pop) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      count <= count + {{ADDR_W{1'b0}}, push} - {{ADDR_W{1'b0}}, pop};
    end
  end

  always @(posedge clk) begin
    if (push) begin
      slot[wr_ptr] <= push_data;
    end
  end

endmodule
