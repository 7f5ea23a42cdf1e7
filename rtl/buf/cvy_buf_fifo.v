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

  // two entries per word of a one-port RAM; the top bit marks a word that
  // carries only its low entry
  localparam WORDS = DEPTH / 2;
  localparam WORD_W = 2 * WIDTH + 1;
  localparam ADDR_W = $clog2(WORDS);
  localparam COUNT_W = ADDR_W + 1;
  localparam SLOTS = 8;
  localparam SLOT_W = 3;
  localparam SLOT_CNT_W = SLOT_W + 1;

  // a read is issued only while its two entries and those of the read in
  // flight fit in the slots
  localparam [SLOT_CNT_W-1:0] ISSUE_LIMIT = SLOTS - 2;

  input wire clk;
  input wire rst_n;
  input wire push;
  input wire [WIDTH-1:0] push_data;
  input wire pop;
  output wire out_valid;
  output wire [WIDTH-1:0] out_data;

  // write side
  reg hold_valid;
  reg [WIDTH-1:0] hold_data;
  reg [COUNT_W-1:0] wr_count;
  wire ram_empty;
  wire write_pair;
  wire write_single;
  wire write_now;
  wire [WORD_W-1:0] write_word;

  // read side
  reg [COUNT_W-1:0] rd_count;
  reg rd_pending;
  wire read_ready;
  wire issue;
  wire [WORD_W-1:0] ram_rd_data;
  wire rd_single;

  // output slots
  reg [WIDTH-1:0] slot[0:SLOTS-1];
  reg [SLOT_W-1:0] slot_head;
  reg [SLOT_W-1:0] slot_tail;
  reg [SLOT_CNT_W-1:0] slot_count;
  wire take;
  wire [SLOT_CNT_W-1:0] slot_in;
  wire [SLOT_CNT_W-1:0] slot_reserved;

  // The RAM is empty when the write and read counts, one bit wider than
  // the address, agree. No word count is kept, because its update put the
  // late push in front of an adder.
  assign ram_empty = (wr_count == rd_count);

  // pairing
  //
  // A lone entry is written on its own only when the RAM holds no word, so
  // a short queue is not kept waiting for a second push. That leaves at most
  // one such word in the RAM, and DEPTH entries still fit.
  assign write_pair = push & hold_valid;
  assign write_single = ~push & hold_valid & ram_empty;
  assign write_now = write_pair | write_single;
  assign write_word = write_pair ? {1'b0, push_data, hold_data} : {1'b1, {WIDTH{1'b0}}, hold_data};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
    end else if (push) begin
      hold_valid <= ~hold_valid;
    end else if (write_single) begin
      hold_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (push && !hold_valid) begin
      hold_data <= push_data;
    end
  end

  // a write takes the port; reads use the cycles between, and the late
  // push only selects between counts prepared from registers
  assign slot_reserved = slot_count + {{(SLOT_CNT_W - 2) {1'b0}}, rd_pending, 1'b0};
  assign read_ready = ~ram_empty & (slot_reserved <= ISSUE_LIMIT);
  assign issue = read_ready & ~write_now;

  cvy_ram_sp #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk(clk),
      .en(write_now | issue),
      .we(write_now),
      .addr(write_now ? wr_count[ADDR_W-1:0] : rd_count[ADDR_W-1:0]),
      .wdata(write_word),
      .rdata(ram_rd_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_count   <= {COUNT_W{1'b0}};
      rd_count   <= {COUNT_W{1'b0}};
      rd_pending <= 1'b0;
    end else begin
      if (write_now) begin
        wr_count <= wr_count + 1'b1;
      end
      if (issue) begin
        rd_count <= rd_count + 1'b1;
      end
      rd_pending <= issue;
    end
  end

  // output slots, a ring read at slot_head
  assign rd_single = ram_rd_data[WORD_W-1];
  assign take = pop & (slot_count != {SLOT_CNT_W{1'b0}});
  assign slot_in = {{(SLOT_CNT_W - 2) {1'b0}}, rd_pending & ~rd_single, rd_pending & rd_single};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_head  <= {SLOT_W{1'b0}};
      slot_tail  <= {SLOT_W{1'b0}};
      slot_count <= {SLOT_CNT_W{1'b0}};
    end else begin
      if (take) begin
        slot_head <= slot_head + 1'b1;
      end
      slot_tail  <= slot_tail + slot_in[SLOT_W-1:0];
      slot_count <= slot_count + slot_in - {{(SLOT_CNT_W - 1) {1'b0}}, take};
    end
  end

  always @(posedge clk) begin
    if (rd_pending) begin
      slot[slot_tail] <= ram_rd_data[WIDTH-1:0];
      if (!rd_single) begin
        slot[slot_tail+1'b1] <= ram_rd_data[2*WIDTH-1:WIDTH];
      end
    end
  end

  assign out_valid = (slot_count != {SLOT_CNT_W{1'b0}});
  assign out_data  = slot[slot_head];

endmodule
