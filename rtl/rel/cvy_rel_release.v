module cvy_rel_release (
    clk,
    rst_n,
    time_ns,
    epoch,
    push,
    push_tag,
    push_entry,
    pop,
    ready,
    head_entry,
    count
);

  parameter DEPTH = 256;

  `include "cvy_defs.vh"

  localparam DUE_W = 18;
  localparam LOW_W = DUE_W - 1;
  localparam DUE_TAG_W = DUE_W + EPOCH_W;
  localparam WIDTH = DUE_TAG_W + ENQ_W;
  localparam ADDR_W = $clog2(DEPTH);
  localparam COUNT_W = ADDR_W + 1;

  input wire clk;
  input wire rst_n;
  input wire [DUE_W-1:0] time_ns;
  input wire [EPOCH_W-1:0] epoch;
  input wire push;
  input wire [DUE_TAG_W-1:0] push_tag;
  input wire [ENQ_W-1:0] push_entry;
  input wire pop;
  output reg ready;
  output wire [ENQ_W-1:0] head_entry;
  output reg [COUNT_W-1:0] count;

  reg [COUNT_W-1:0] wr_ptr;
  reg [COUNT_W-1:0] rd_ptr;
  reg [WIDTH-1:0] slot0;
  reg [WIDTH-1:0] slot1;
  reg [1:0] slots;
  reg head_slot;
  reg fill_slot;
  reg inflight;
  wire [WIDTH-1:0] rd_data;
  wire ram_has;
  wire fetch;
  wire [1:0] slots_left;
  wire [1:0] slots_next;
  wire head_slot_next;
  wire fill_due;
  wire [1:0] slot_due;

  // a < b, from a prefix tree of less and equal over growing spans
  function below;
    input [LOW_W-1:0] a;
    input [LOW_W-1:0] b;
    reg [LOW_W-1:0] less;
    reg [LOW_W-1:0] same;
    integer span;
    integer bit_index;
    begin
      less = ~a & b;
      same = ~(a ^ b);
      for (span = 1; span < LOW_W; span = span * 2) begin
        for (bit_index = LOW_W - 1; bit_index >= span; bit_index = bit_index - 1) begin
          less[bit_index] = less[bit_index] | (same[bit_index] & less[bit_index-span]);
          same[bit_index] = same[bit_index] & same[bit_index-span];
        end
      end
      below = less[LOW_W-1];
    end
  endfunction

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

  // an entry of an earlier epoch is due at once; the time is compared
  // modulo 2^18 by the sign of time less due
  function is_due;
    input [DUE_TAG_W-1:0] tag;
    input [DUE_W-1:0] now;
    input [EPOCH_W-1:0] now_epoch;
    begin
      is_due = (tag[DUE_TAG_W-1-:EPOCH_W] != now_epoch) ||
          !(now[DUE_W-1] ^ tag[DUE_W-1] ^ below(now[LOW_W-1:0], tag[LOW_W-1:0]));
    end
  endfunction

  // Entries wait in order in the array and in a ring of two words ahead of
  // it, so that a pop moves no data.
  assign ram_has = (wr_ptr != rd_ptr);
  assign fetch = ram_has && (pop ? (slots + {1'b0, inflight} < 2'd3) : (slots + {1'b0, inflight} < 2'd2));

  assign head_entry = head_slot ? slot1[ENQ_W-1:0] : slot0[ENQ_W-1:0];

  // The time at the port is the time of the next cycle's check, so that
  // check is made one cycle ahead on every word that can be the next head,
  // and ready is a register.
  assign slots_left = slots - {1'b0, pop};
  assign slots_next = slots_left + {1'b0, inflight};
  assign head_slot_next = head_slot ^ pop;
  assign slot_due[0] = is_due(slot0[ENQ_W+:DUE_TAG_W], time_ns, epoch);
  assign slot_due[1] = is_due(slot1[ENQ_W+:DUE_TAG_W], time_ns, epoch);
  assign fill_due = is_due(rd_data[ENQ_W+:DUE_TAG_W], time_ns, epoch);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {COUNT_W{1'b0}};
      rd_ptr <= {COUNT_W{1'b0}};
      count <= {COUNT_W{1'b0}};
      ready <= 1'b0;
      inflight <= 1'b0;
      slots <= 2'd0;
      head_slot <= 1'b0;
      fill_slot <= 1'b0;
      slot0 <= {WIDTH{1'b0}};
      slot1 <= {WIDTH{1'b0}};
    end else begin
      if (push) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (fetch) begin
        rd_ptr <= rd_ptr + 1'b1;
      end

      if (push && !pop) begin
        count <= count + 1'b1;
      end else if (pop && !push) begin
        count <= count - 1'b1;
      end
      inflight <= fetch;
      slots <= slots_next;

      if (slots_next == 2'd0) begin
        ready <= 1'b0;
      end else if (inflight && slots_left == 2'd0) begin
        ready <= fill_due;
      end else begin
        ready <= head_slot_next ? slot_due[1] : slot_due[0];
      end

      if (pop) begin
        head_slot <= !head_slot;
      end
      if (inflight) begin
        fill_slot <= !fill_slot;
        if (fill_slot) begin
          slot1 <= rd_data;
        end else begin
          slot0 <= rd_data;
        end
      end
    end
  end

endmodule
