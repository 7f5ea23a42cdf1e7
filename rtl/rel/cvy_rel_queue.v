module cvy_rel_queue (
    clk,
    rst_n,
    now_ns,
    now_near,
    now_epoch,
    push,
    push_tag,
    push_entry,
    take,
    offer_select,
    offer_valid,
    offer_near,
    offer_key,
    offer_entry,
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
  input wire [DUE_W-1:0] now_near;
  input wire [EPOCH_W-1:0] now_epoch;
  input wire push;
  input wire [DUE_TAG_W-1:0] push_tag;
  input wire [ENQ_W-1:0] push_entry;
  input wire take;
  output reg [1:0] offer_select;
  output wire [1:0] offer_valid;
  output wire [1:0] offer_near;
  output wire [2*RKEY_W-1:0] offer_key;
  output wire [ENQ_W-1:0] offer_entry;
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

  // Four words ahead of the array in a ring. A word taken for release is
  // popped in the next cycle, from a register, and the word behind it is
  // offered meanwhile. Both offers are prepared in registers, so the take
  // reaches only the register that selects between them.
  localparam RING = 4;
  localparam RING_W = 2;

  reg [WIDTH-1:0] ring[0:RING-1];
  reg [RING_W-1:0] head_ptr;
  reg [RING_W-1:0] tail_ptr;
  reg [RING_W:0] held;
  reg taken;
  reg stay_valid;
  reg stay_near;
  reg [RKEY_W-1:0] stay_key;
  reg move_valid;
  reg move_near;
  reg [RKEY_W-1:0] move_key;
  wire pop;
  wire head_valid;
  wire [RKEY_W-1:0] ring_key[0:RING-1];
  wire [RING_W-1:0] second_ptr;
  wire [RING_W-1:0] head_next;
  wire [RING_W-1:0] second_next;
  wire [RING_W-1:0] offer_ptr;
  integer slot;
  genvar position;

  generate
    for (position = 0; position < RING; position = position + 1) begin : g_key
      assign ring_key[position] = key_of(ring[position][WIDTH-1:ENQ_W], now_ns, now_epoch);
    end
  endgenerate

  assign pop = taken;
  assign head_valid = (held != 3'd0);
  assign second_ptr = head_ptr + 1'b1;
  assign fetch = (wr_ptr != rd_ptr) &&
      ({1'b0, held} + {{RING_W{1'b0}}, inflight} < RING + {{RING_W{1'b0}}, pop});

  // head and second word of the next cycle
  assign head_next = pop ? second_ptr : head_ptr;
  assign second_next = head_next + 1'b1;

  // Both offers go out with a one-hot select (stay in bit 0), so that the
  // egress can order them before the select.
  assign offer_valid = {move_valid, stay_valid};
  assign offer_near = {move_near, stay_near};
  assign offer_key = {move_key, stay_key};
  assign offer_ptr = offer_select[1] ? second_ptr : head_ptr;
  assign offer_entry = ring[offer_ptr][ENQ_W-1:0];

  // near: due before now_near, found without the saturation of key_of
  function near_of;
    input [DUE_TAG_W-1:0] tag;
    input [DUE_W-1:0] now;
    input [DUE_W-1:0] near_time;
    input [EPOCH_W-1:0] epoch_now;
    reg [DUE_W-1:0] diff;
    reg [DUE_W-1:0] beyond;
    begin
      diff = tag[DUE_W-1:0] - now;
      beyond = tag[DUE_W-1:0] - near_time;
      near_of = (tag[DUE_W+:EPOCH_W] != epoch_now) || diff[DUE_W-1] || beyond[DUE_W-1];
    end
  endfunction

  wire [RING-1:0] ring_near;

  generate
    for (position = 0; position < RING; position = position + 1) begin : g_near
      assign ring_near[position] = near_of(
          ring[position][WIDTH-1:ENQ_W], now_ns, now_near, now_epoch
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {COUNT_W{1'b0}};
      rd_ptr <= {COUNT_W{1'b0}};
      count <= {COUNT_W{1'b0}};
      inflight <= 1'b0;
      crowded <= 1'b0;
      taken <= 1'b0;
      offer_select <= 2'b01;
      head_ptr <= {RING_W{1'b0}};
      tail_ptr <= {RING_W{1'b0}};
      held <= {(RING_W + 1) {1'b0}};
      stay_valid <= 1'b0;
      stay_near <= 1'b0;
      stay_key <= RKEY_FAR;
      move_valid <= 1'b0;
      move_near <= 1'b0;
      move_key <= RKEY_FAR;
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
      taken <= take;
      offer_select <= {take, !take};

      if (inflight) begin
        ring[tail_ptr] <= rd_data;
        tail_ptr <= tail_ptr + 1'b1;
      end
      held <= held - {{RING_W{1'b0}}, pop} + {{RING_W{1'b0}}, inflight};
      head_ptr <= head_next;

      // a word that has just arrived gets its key a cycle later
      stay_valid <= pop ? (held >= 3'd2) : (held != 3'd0);
      stay_near <= ring_near[head_next];
      stay_key <= ring_key[head_next];
      move_valid <= pop ? (held >= 3'd3) : (held >= 3'd2);
      move_near <= ring_near[second_next];
      move_key <= ring_key[second_next];
    end
  end

endmodule
