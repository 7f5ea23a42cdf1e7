module cvy_rel_queue (
    clk,
    rst_n,
    now_ns,
    now_epoch,
    push,
    push_tag,
    push_entry,
    pop,
    head_valid,
    head_key,
    head_entry,
    crowded
);

  `include "cvy_defs.vh"

  parameter DEPTH = 64;
  // room kept for moves already under way when crowded is seen
  parameter LIMIT = 56;

  localparam DUE_W = 18;
  localparam DUE_TAG_W = DUE_W + EPOCH_W;
  localparam WIDTH = DUE_TAG_W + ENQ_W;
  localparam ADDR_W = $clog2(DEPTH);
  localparam COUNT_W = ADDR_W + 1;
  localparam RKEY_W = 11;
  localparam [RKEY_W-1:0] RKEY_OLD = {1'b1, {(RKEY_W - 1) {1'b0}}};
  localparam [RKEY_W-1:0] RKEY_LATE = {1'b1, {(RKEY_W - 2) {1'b0}}, 1'b1};
  localparam [RKEY_W-1:0] RKEY_FAR = {1'b0, {(RKEY_W - 1) {1'b1}}};

  input wire clk;
  input wire rst_n;
  input wire [DUE_W-1:0] now_ns;
  input wire [EPOCH_W-1:0] now_epoch;
  input wire push;
  input wire [DUE_TAG_W-1:0] push_tag;
  input wire [ENQ_W-1:0] push_entry;
  input wire pop;
  output wire head_valid;
  output reg [RKEY_W-1:0] head_key;
  output wire [ENQ_W-1:0] head_entry;
  output reg crowded;

  // key of a tag against the time stage: ns to due, saturated, and the
  // lowest value for an older epoch
  function [RKEY_W-1:0] key_of;
    input [DUE_TAG_W-1:0] tag;
    input [DUE_W-1:0] now;
    input [EPOCH_W-1:0] epoch_now;
    reg [DUE_W-1:0] diff;
    begin
      diff = tag[DUE_W-1:0] - now;
      if (tag[DUE_W+:EPOCH_W] != epoch_now) begin
        key_of = RKEY_OLD;
      end else if (!diff[DUE_W-1] && diff[DUE_W-2:RKEY_W-1] != {(DUE_W - RKEY_W) {1'b0}}) begin
        key_of = RKEY_FAR;
      end else if (diff[DUE_W-1] && diff[DUE_W-2:RKEY_W-1] != {(DUE_W - RKEY_W) {1'b1}}) begin
        key_of = RKEY_LATE;
      end else if (diff[RKEY_W-1:0] == RKEY_OLD) begin
        key_of = RKEY_LATE;
      end else begin
        key_of = diff[RKEY_W-1:0];
      end
    end
  endfunction

  reg [COUNT_W-1:0] wr_ptr;
  reg [COUNT_W-1:0] rd_ptr;
  reg [COUNT_W-1:0] count;
  reg inflight;
  wire [WIDTH-1:0] rd_data;
  wire fetch;

  cvy_ram_tp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk(clk),
      .rd_en(fetch),
      .rd_addr(rd_ptr[ADDR_W-1:0]),
      .rd_data(rd_data),
      .wr_en(push),
      .wr_addr(wr_ptr[ADDR_W-1:0]),
      .wr_data({push_tag, push_entry})
  );

  // Four words ahead of the array in a ring. A pop moves only the head
  // pointer, and words enter at the tail, so the late pop reaches few
  // registers. The ring is read ahead without counting this cycle's pop,
  // and a word that has just arrived gets its key in the next cycle. Every
  // word of the ring has its own key, so that the pop only chooses between
  // two of them.
  localparam RING = 4;
  localparam RING_W = 2;

  reg [WIDTH-1:0] ring[0:RING-1];
  reg [RING_W-1:0] head_ptr;
  reg [RING_W-1:0] tail_ptr;
  reg [RING_W:0] held;
  reg head_ready;
  wire [RKEY_W-1:0] ring_key[0:RING-1];
  wire [RING_W-1:0] second_ptr;
  integer slot;
  genvar position;

  generate
    for (position = 0; position < RING; position = position + 1) begin : g_key
      assign ring_key[position] = key_of(ring[position][WIDTH-1:ENQ_W], now_ns, now_epoch);
    end
  endgenerate

  assign second_ptr = head_ptr + 1'b1;
  assign fetch = (wr_ptr != rd_ptr) && ({1'b0, held} + {{RING_W{1'b0}}, inflight} < RING);

  assign head_valid = head_ready;
  assign head_entry = ring[head_ptr][ENQ_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {COUNT_W{1'b0}};
      rd_ptr <= {COUNT_W{1'b0}};
      count <= {COUNT_W{1'b0}};
      inflight <= 1'b0;
      crowded <= 1'b0;
      head_ptr <= {RING_W{1'b0}};
      tail_ptr <= {RING_W{1'b0}};
      held <= {(RING_W + 1) {1'b0}};
      head_ready <= 1'b0;
      head_key <= RKEY_FAR;
      for (slot = 0; slot < RING; slot = slot + 1) begin
        ring[slot] <= {WIDTH{1'b0}};
      end
    end else begin
      if (push) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (fetch) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      count <= count + {{ADDR_W{1'b0}}, push} - {{ADDR_W{1'b0}}, pop};
      crowded <= (count >= LIMIT);
      inflight <= fetch;

      if (inflight) begin
        ring[tail_ptr] <= rd_data;
        tail_ptr <= tail_ptr + 1'b1;
      end
      held <= held - {{RING_W{1'b0}}, pop} + {{RING_W{1'b0}}, inflight};

      if (pop) begin
        head_ptr   <= second_ptr;
        head_ready <= (held >= 3'd2);
        head_key   <= ring_key[second_ptr];
      end else begin
        head_ready <= (held != 3'd0);
        head_key   <= ring_key[head_ptr];
      end
    end
  end

endmodule
