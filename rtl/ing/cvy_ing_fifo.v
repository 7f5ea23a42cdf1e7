module cvy_ing_fifo (
    clk,
    rst_n,
    push,
    push_data,
    pop,
    head_valid,
    head_data,
    free
);

  parameter DEPTH = 32;
  parameter WIDTH = 64;

  localparam ADDR_W = $clog2(DEPTH);
  localparam COUNT_W = ADDR_W + 1;

  input wire clk;
  input wire rst_n;
  input wire push;
  input wire [WIDTH-1:0] push_data;
  input wire pop;
  output wire head_valid;
  output wire [WIDTH-1:0] head_data;
  output wire [COUNT_W-1:0] free;

  reg [ADDR_W-1:0] wr_ptr;
  reg [ADDR_W-1:0] rd_ptr;
  reg [COUNT_W-1:0] count;
  reg [COUNT_W-1:0] in_ram;
  reg read_pending;
  reg out_valid;
  reg [WIDTH-1:0] out_data;
  reg spare_valid;
  reg [WIDTH-1:0] spare_data;

  wire [WIDTH-1:0] rd_data;
  wire pop_fire;
  wire [1:0] held;
  wire room_now;
  wire room_on_pop;
  wire rd_en;
  wire [COUNT_W-1:0] in_ram_kept;
  wire [COUNT_W-1:0] in_ram_read;

  // A read goes out while fewer than two entries are held or in flight,
  // counting the one a pop takes. The pop, which arrives late, only selects
  // between two conditions known from registers.
  assign pop_fire = pop && out_valid;
  assign held = {1'b0, out_valid} + {1'b0, spare_valid} + {1'b0, read_pending};
  assign room_now = (held < 2'd2);
  assign room_on_pop = (held == 2'd2) && out_valid;
  assign rd_en = (in_ram != {COUNT_W{1'b0}}) && (room_now || (room_on_pop && pop));
  assign in_ram_kept = in_ram + {{(COUNT_W - 1) {1'b0}}, push};
  assign in_ram_read = in_ram_kept - 1'b1;

  assign head_valid = out_valid;
  assign head_data = out_data;
  assign free = DEPTH[COUNT_W-1:0] - count;

  cvy_ram_tp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk(clk),
      .rd_en(rd_en),
      .rd_addr(rd_ptr),
      .rd_data(rd_data),
      .wr_en(push),
      .wr_addr(wr_ptr),
      .wr_data(push_data)
  );

  // pointers and counts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {ADDR_W{1'b0}};
      rd_ptr <= {ADDR_W{1'b0}};
      count <= {COUNT_W{1'b0}};
      in_ram <= {COUNT_W{1'b0}};
      read_pending <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (rd_en) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      count <= count + {{(COUNT_W - 1) {1'b0}}, push} - {{(COUNT_W - 1) {1'b0}}, pop_fire};
      in_ram <= rd_en ? in_ram_read : in_ram_kept;
      read_pending <= rd_en;
    end
  end

  // two-entry output stage hides the read latency
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid   <= 1'b0;
      spare_valid <= 1'b0;
    end else if (!out_valid || pop_fire) begin
      if (spare_valid) begin
        out_valid   <= 1'b1;
        spare_valid <= read_pending;
      end else begin
        out_valid <= read_pending;
      end
    end else if (read_pending) begin
      spare_valid <= 1'b1;
    end
  end

  // At most two entries are held or in flight, so a read lands while the
  // spare is empty. The spare can then take every read whether or not it is
  // kept, which leaves the pop out of its wide enable.
  always @(posedge clk) begin
    if (!out_valid || pop_fire) begin
      if (spare_valid) begin
        out_data <= spare_data;
      end else if (read_pending) begin
        out_data <= rd_data;
      end
    end
    if (read_pending) begin
      spare_data <= rd_data;
    end
  end

endmodule
