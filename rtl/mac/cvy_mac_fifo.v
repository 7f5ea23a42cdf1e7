module cvy_mac_fifo (
    clk,
    rst_n,
    push,
    push_data,
    pop,
    pop_valid,
    pop_data
);

  parameter DEPTH = 32;
  parameter WIDTH = 8;

  localparam PTR_W = $clog2(DEPTH);

  input wire clk;
  input wire rst_n;
  input wire push;
  input wire [WIDTH-1:0] push_data;
  input wire pop;
  output wire pop_valid;
  output wire [WIDTH-1:0] pop_data;

  reg [WIDTH-1:0] entries[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr;
  reg [PTR_W-1:0] rd_ptr;
  reg [PTR_W:0] count;

  wire full;
  wire do_push;
  wire do_pop;

  assign pop_valid = (count != {(PTR_W + 1) {1'b0}});
  assign pop_data = entries[rd_ptr];
  assign full = (count == DEPTH[PTR_W:0]);
  assign do_push = push & ~full;
  assign do_pop = pop & pop_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {PTR_W{1'b0}};
      rd_ptr <= {PTR_W{1'b0}};
      count  <= {(PTR_W + 1) {1'b0}};
    end else begin
      if (do_push) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (do_pop) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      if (do_push & ~do_pop) begin
        count <= count + 1'b1;
      end else if (do_pop & ~do_push) begin
        count <= count - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (do_push) begin
      entries[wr_ptr] <= push_data;
    end
  end

endmodule
