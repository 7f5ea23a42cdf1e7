module cvy_egr_eth_fifo (
    clk,
    rst_n,
    push,
    push_data,
    pop,
    head_valid,
    head_data,
    count,
    full
);

  parameter DEPTH = 8;
  parameter WIDTH = 32;

  localparam PTR_W = $clog2(DEPTH);
  localparam CNT_W = PTR_W + 1;
  localparam [CNT_W-1:0] DEPTH_CNT = DEPTH;

  input wire clk;
  input wire rst_n;
  input wire push;
  input wire [WIDTH-1:0] push_data;
  input wire pop;
  output wire head_valid;
  output wire [WIDTH-1:0] head_data;
  output reg [CNT_W-1:0] count;
  output wire full;

  reg [PTR_W:0] wr_ptr;
  reg [PTR_W:0] rd_ptr;
  reg read_s1;
  reg [1:0] out_count;
  reg [WIDTH-1:0] out_data0;

  wire [WIDTH-1:0] ram_rd_data;
  wire ram_has_data;
  wire [1:0] out_after_pop;
  wire [1:0] out_settled;
  wire head_room;
  wire read_s0;

  // storage
  cvy_ram_tp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk(clk),
      .rd_en(read_s0),
      .rd_addr(rd_ptr[PTR_W-1:0]),
      .rd_data(ram_rd_data),
      .wr_en(push),
      .wr_addr(wr_ptr[PTR_W-1:0]),
      .wr_data(push_data)
  );

  // Two-entry head, so that a pop every cycle is sustained. The second entry
  // stays in the read register of the RAM, which holds it until the next
  // read, and that read is issued only once the second entry moves up.
  // A read in flight arrives only while the head holds at most one entry, so
  // the head never has more than two and a pop always makes room. The pop
  // comes late from the consumer and is kept to the last gate of the read.
  assign ram_has_data = (wr_ptr != rd_ptr);
  assign out_after_pop = out_count - {1'b0, pop};
  assign out_settled = out_after_pop + {1'b0, read_s1};
  assign head_room = (out_count == 2'd0) || ((out_count == 2'd1) && !read_s1);
  assign read_s0 = ram_has_data && (pop || head_room);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {(PTR_W + 1) {1'b0}};
      rd_ptr <= {(PTR_W + 1) {1'b0}};
      read_s1 <= 1'b0;
      out_count <= 2'd0;
      count <= {CNT_W{1'b0}};
    end else begin
      if (push) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (read_s0) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      read_s1 <= read_s0;
      out_count <= out_settled;
      count <= count + {{(CNT_W - 1) {1'b0}}, push} - {{(CNT_W - 1) {1'b0}}, pop};
    end
  end

  always @(posedge clk) begin
    if (pop || (read_s1 && (out_count == 2'd0))) begin
      out_data0 <= ram_rd_data;
    end
  end

  assign head_valid = (out_count != 2'd0);
  assign head_data = out_data0;
  assign full = (count == DEPTH_CNT);

endmodule
