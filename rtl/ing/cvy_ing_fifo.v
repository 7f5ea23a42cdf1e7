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

  // the low HEAD_W bits of the head entry and its valid come straight from
  // registers, the rest through a four-way select
  parameter HEAD_W = 8;

  localparam ADDR_W = $clog2(DEPTH);
  localparam COUNT_W = ADDR_W + 1;
  localparam SLOTS = 4;
  localparam SLOT_CNT_W = 3;
  localparam [SLOT_CNT_W-1:0] SLOT_FULL = SLOTS;

  input wire clk;
  input wire rst_n;
  input wire push;
  input wire [WIDTH-1:0] push_data;
  input wire pop;
  output wire head_valid;
  output reg [WIDTH-1:0] head_data;
  output wire [COUNT_W-1:0] free;

  reg [ADDR_W-1:0] wr_ptr;
  reg [ADDR_W-1:0] rd_ptr;
  reg [COUNT_W-1:0] count;
  reg [COUNT_W-1:0] in_ram;
  reg read_pending;
  reg popped;
  reg [SLOT_CNT_W-1:0] slot_count;
  reg [SLOTS-1:0] head_sel;
  reg [SLOTS-1:0] tail_sel;
  reg [WIDTH-1:0] slot[0:SLOTS-1];
  reg [HEAD_W-1:0] head_low[0:SLOTS-1];
  reg [WIDTH-1:0] ring_data;
  reg view_valid;
  reg [HEAD_W-1:0] view_low;

  wire [WIDTH-1:0] rd_data;
  wire rd_en;
  wire [SLOTS-1:0] view_sel;
  wire [SLOT_CNT_W-1:0] slots_left;
  wire [SLOT_CNT_W-1:0] land_at;
  wire [SLOT_CNT_W-1:0] slots_next;
  wire pop_fire;
  wire [COUNT_W-1:0] count_keep;
  wire [COUNT_W-1:0] in_ram_keep;
  wire [HEAD_W-1:0] low_next[0:SLOTS-1];
  integer index;

  // A pop takes effect one cycle late, from the register popped, and the
  // head shown in that cycle is the entry behind it. The late pop then
  // reaches a single register and none of the queue state.
  assign slots_left = slot_count - {{(SLOT_CNT_W - 1) {1'b0}}, popped};
  assign land_at = slots_left;
  assign view_sel = popped ? {head_sel[SLOTS-2:0], head_sel[SLOTS-1]} : head_sel;
  assign slots_next = slots_left + {{(SLOT_CNT_W - 1) {1'b0}}, read_pending};
  assign pop_fire = pop && view_valid;
  assign head_valid = view_valid;
  assign rd_en = (in_ram != {COUNT_W{1'b0}}) &&
      (slot_count + {{(SLOT_CNT_W - 1) {1'b0}}, read_pending} < SLOT_FULL);
  assign free = DEPTH[COUNT_W-1:0] - count;

  // the late push only picks between two sums
  assign count_keep = count - {{(COUNT_W - 1) {1'b0}}, popped};
  assign in_ram_keep = in_ram - {{(COUNT_W - 1) {1'b0}}, rd_en};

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
      popped <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (rd_en) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      count <= push ? (count_keep + 1'b1) : count_keep;
      in_ram <= push ? (in_ram_keep + 1'b1) : in_ram_keep;
      read_pending <= rd_en;
      popped <= pop_fire;
    end
  end

  // output slots, a ring of four
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_count <= {SLOT_CNT_W{1'b0}};
      head_sel   <= {{(SLOTS - 1) {1'b0}}, 1'b1};
      tail_sel   <= {{(SLOTS - 1) {1'b0}}, 1'b1};
    end else begin
      slot_count <= slots_next;
      head_sel   <= view_sel;
      if (read_pending) begin
        tail_sel <= {tail_sel[SLOTS-2:0], tail_sel[SLOTS-1]};
      end
    end
  end

  always @(posedge clk) begin
    for (index = 0; index < SLOTS; index = index + 1) begin
      if (read_pending && tail_sel[index]) begin
        slot[index] <= rd_data;
      end
    end
  end

  always @* begin
    ring_data = {WIDTH{1'b0}};
    for (index = 0; index < SLOTS; index = index + 1) begin
      ring_data = ring_data | (slot[index] & {WIDTH{view_sel[index]}});
    end
    head_data = {ring_data[WIDTH-1:HEAD_W], view_low};
  end

  // The low bits also sit in a queue that shifts by the pop of the last
  // cycle. Their next head and the next valid are prepared from registers,
  // and the pop of this cycle only picks one of two. The pick takes the pop
  // without its valid, because a pop comes only with a valid head.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_valid <= 1'b0;
    end else if (pop) begin
      view_valid <= (slots_next > {{(SLOT_CNT_W - 1) {1'b0}}, 1'b1});
    end else begin
      view_valid <= (slots_next != {SLOT_CNT_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    view_low <= pop ? low_next[1] : low_next[0];
  end

  genvar position;

  generate
    for (position = 0; position < SLOTS; position = position + 1) begin : g_low
      localparam [SLOT_CNT_W-1:0] POSITION = position;
      wire [HEAD_W-1:0] behind;

      if (position < SLOTS - 1) begin : g_shift
        assign behind = head_low[position+1];
      end else begin : g_last
        assign behind = head_low[position];
      end

      assign low_next[position] = (read_pending && (land_at == POSITION)) ? rd_data[HEAD_W-1:0] :
          popped ? behind : head_low[position];

      always @(posedge clk) begin
        head_low[position] <= low_next[position];
      end
    end
  endgenerate

endmodule
