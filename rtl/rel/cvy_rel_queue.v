module cvy_rel_queue (
    clk,
    rst_n,
    now_ns,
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

  // An offer is near when it can fall due in the next cycle, with a step of
  // up to 7 ns and a rest of up to 7 ns, that is within 14 ns.
  localparam [RKEY_W-1:0] NEAR_NS = 15;
  localparam HIGH_W = DUE_W - RKEY_W;

  // Key and near flag of a tag against the time stage. The key is the ns to
  // due, saturated, and the lowest value for an older epoch. The difference
  // is formed in a low and a high part, and the borrow of the low part only
  // selects between flags of the high part found beside it, so that no
  // carry runs through all 18 bits.
  function [RKEY_W:0] offer_of;
    input [DUE_TAG_W-1:0] tag;
    input [DUE_W-1:0] now;
    input [EPOCH_W-1:0] epoch_now;
    reg [RKEY_W:0] low;
    reg [HIGH_W-1:0] high;
    reg high_zero;
    reg high_ones;
    reg negative;
    reg near;
    reg [RKEY_W-1:0] key;
    begin
      low  = {1'b0, tag[RKEY_W-1:0]} - {1'b0, now[RKEY_W-1:0]};
      high = tag[DUE_W-1:RKEY_W] - now[DUE_W-1:RKEY_W];

      // high part of the difference is zero, all ones, or negative
      if (low[RKEY_W]) begin
        high_zero = (high == {{(HIGH_W - 1) {1'b0}}, 1'b1});
        high_ones = (high == {HIGH_W{1'b0}});
        negative  = (high == {HIGH_W{1'b0}}) || (high[HIGH_W-1] && high[HIGH_W-2:0] != {(HIGH_W - 1) {1'b0}});
      end else begin
        high_zero = (high == {HIGH_W{1'b0}});
        high_ones = (high == {HIGH_W{1'b1}});
        negative  = high[HIGH_W-1];
      end

      if (tag[DUE_W+:EPOCH_W] != epoch_now) begin
        key = RKEY_OLD;
      end else if (!negative && !(high_zero && !low[RKEY_W-1])) begin
        key = RKEY_FAR;
      end else if (negative && !(high_ones && low[RKEY_W-1])) begin
        key = RKEY_LATE;
      end else if (low[RKEY_W-1:0] == RKEY_OLD) begin
        key = RKEY_LATE;
      end else begin
        key = low[RKEY_W-1:0];
      end

      near = (tag[DUE_W+:EPOCH_W] != epoch_now) || negative || (high_zero && low[RKEY_W-1:0] < NEAR_NS);
      offer_of = {near, key};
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

  // Four words ahead of the array, with the head in word 0. A word taken
  // for release is popped in the next cycle, from a register, and the word
  // behind it is offered meanwhile. Both offers are prepared in registers,
  // so the take reaches only the register that selects between them.
  localparam RING = 4;
  localparam RING_W = 2;

  reg [WIDTH-1:0] ring[0:RING-1];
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
  wire [RING_W:0] fill;
  wire [RKEY_W:0] word_offer[0:RING-2];
  wire [RKEY_W:0] stay_next;
  wire [RKEY_W:0] move_next;
  integer slot;
  genvar position;

  assign pop = taken;
  assign head_valid = (held != 3'd0);
  assign fetch = (wr_ptr != rd_ptr) &&
      ({1'b0, held} + {{RING_W{1'b0}}, inflight} < RING + {{RING_W{1'b0}}, pop});

  // an arriving word is written behind the words that stay after a pop
  assign fill = held - {{RING_W{1'b0}}, pop};

  // Both offers go out with a one-hot select (stay in bit 0), so that the
  // egress can order them before the select.
  assign offer_valid = {move_valid, stay_valid};
  assign offer_near = {move_near, stay_near};
  assign offer_key = {move_key, stay_key};
  assign offer_entry = offer_select[1] ? ring[1][ENQ_W-1:0] : ring[0][ENQ_W-1:0];

  // Offers are formed for the first three words, and the pop only selects
  // among them, so that every subtract starts from registers.
  generate
    for (position = 0; position < RING - 1; position = position + 1) begin : g_word
      assign word_offer[position] = offer_of(ring[position][WIDTH-1:ENQ_W], now_ns, now_epoch);
    end
  endgenerate

  assign stay_next = pop ? word_offer[1] : word_offer[0];
  assign move_next = pop ? word_offer[2] : word_offer[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {COUNT_W{1'b0}};
      rd_ptr <= {COUNT_W{1'b0}};
      count <= {COUNT_W{1'b0}};
      inflight <= 1'b0;
      crowded <= 1'b0;
      taken <= 1'b0;
      offer_select <= 2'b01;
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

      if (pop) begin
        for (slot = 0; slot < RING - 1; slot = slot + 1) begin
          ring[slot] <= ring[slot+1];
        end
      end
      if (inflight) begin
        ring[fill[RING_W-1:0]] <= rd_data;
      end
      held <= fill + {{RING_W{1'b0}}, inflight};

      // a word that has just arrived gets its key a cycle later
      stay_valid <= pop ? (held >= 3'd2) : (held != 3'd0);
      {stay_near, stay_key} <= stay_next;
      move_valid <= pop ? (held >= 3'd3) : (held >= 3'd2);
      {move_near, move_key} <= move_next;
    end
  end

endmodule
