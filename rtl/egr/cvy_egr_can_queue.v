module cvy_egr_can_queue (
    clk,
    rst_n,
    in_valid,
    in_prio,
    in_handle,
    pop,
    head_valid,
    head_prio,
    head_handle,
    drop_valid,
    drop_handle
);

  `include "cvy_defs.vh"

  localparam ENTRY_BITS = CAN_PRIO_W + CELL_IDX_W;
  localparam LOW_W = CAN_PRIO_W / 2;
  localparam HIGH_W = CAN_PRIO_W - LOW_W;
  localparam FLAG_BITS = 3;
  localparam SLOT_BITS = FLAG_BITS + ENTRY_BITS;

  input clk;
  input rst_n;
  input in_valid;
  input [CAN_PRIO_W-1:0] in_prio;
  input [CELL_IDX_W-1:0] in_handle;
  input pop;
  output head_valid;
  output [CAN_PRIO_W-1:0] head_prio;
  output [CELL_IDX_W-1:0] head_handle;
  output drop_valid;
  output [CELL_IDX_W-1:0] drop_handle;

  // entry 0 is the head, valid bits fill from entry 0 upwards
  reg [CANQ_DEPTH-1:0] q_valid;
  reg [CANQ_DEPTH*CAN_PRIO_W-1:0] q_prio;
  reg [CANQ_DEPTH*CELL_IDX_W-1:0] q_handle;

  // halves of the compare of each entry against in_prio_s2
  reg [CANQ_DEPTH-1:0] high_lt_s2;
  reg [CANQ_DEPTH-1:0] high_eq_s2;
  reg [CANQ_DEPTH-1:0] low_le_s2;

  reg in_valid_s1;
  reg [CAN_PRIO_W-1:0] in_prio_s1;
  reg [CELL_IDX_W-1:0] in_handle_s1;

  reg in_valid_s2;
  reg [CAN_PRIO_W-1:0] in_prio_s2;
  reg [CELL_IDX_W-1:0] in_handle_s2;
  reg [FLAG_BITS-1:0] in_flags_s2;

  wire [CANQ_DEPTH-1:0] le_s2;
  wire ins_s2;

  // input register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_s1 <= 1'b0;
      in_valid_s2 <= 1'b0;
    end else begin
      in_valid_s1 <= in_valid;
      in_valid_s2 <= in_valid_s1;
    end
  end

  always @(posedge clk) begin
    in_prio_s1   <= in_prio;
    in_handle_s1 <= in_handle;
    in_prio_s2   <= in_prio_s1;
    in_handle_s2 <= in_handle_s1;
  end

  // The compare is split in halves, and the half results are registered
  // with the entry they belong to, so they move with the queue when it
  // shifts at the end of this cycle. The s2 entry that goes in at the same
  // time brings its own compare against in_prio_s1.
  function [FLAG_BITS-1:0] half_compare;
    input [CAN_PRIO_W-1:0] entry_prio;
    input [CAN_PRIO_W-1:0] value;
    begin
      half_compare = {
        entry_prio[LOW_W+:HIGH_W] < value[LOW_W+:HIGH_W],
        entry_prio[LOW_W+:HIGH_W] == value[LOW_W+:HIGH_W],
        entry_prio[0+:LOW_W] <= value[0+:LOW_W]
      };
    end
  endfunction

  // The s2 entry's own flags are taken a cycle early, against the input
  // port, so in_prio_s1 only reaches the compares of the queue entries.
  always @(posedge clk) begin
    in_flags_s2 <= half_compare(in_prio_s1, in_prio);
  end

  // Entries at or below in_prio_s2, a run from the head. With nothing in s2
  // the run is forced to the whole queue, so only a pop moves entries and
  // in_valid_s2 is kept off the wide selects below.
  assign le_s2 = q_valid & (high_lt_s2 | (high_eq_s2 & low_le_s2));

  // insert or drop
  assign ins_s2 = in_valid_s2 & (~q_valid[CANQ_DEPTH-1] | pop);
  assign drop_valid = in_valid_s2 & q_valid[CANQ_DEPTH-1] & ~pop;
  assign drop_handle = in_handle_s2;

  // slots: compare flags, priority, handle
  wire [(CANQ_DEPTH+1)*SLOT_BITS-1:0] slot_ext;
  wire [CANQ_DEPTH+1:0] le_ext;
  wire [SLOT_BITS-1:0] new_slot;

  assign new_slot = {in_flags_s2, in_prio_s2, in_handle_s2};
  assign le_ext   = {1'b0, le_s2, 1'b1};

  genvar g;
  generate
    for (g = 0; g < CANQ_DEPTH; g = g + 1) begin : g_slot
      assign slot_ext[g*SLOT_BITS+:SLOT_BITS] = {
        half_compare(q_prio[g*CAN_PRIO_W+:CAN_PRIO_W], in_prio_s1),
        q_prio[g*CAN_PRIO_W+:CAN_PRIO_W],
        q_handle[g*CELL_IDX_W+:CELL_IDX_W]
      };
    end
  endgenerate

  assign slot_ext[CANQ_DEPTH*SLOT_BITS+:SLOT_BITS] = slot_ext[(CANQ_DEPTH-1)*SLOT_BITS+:SLOT_BITS];

  // pop picks one of the two outcomes last, because it reaches every bit of
  // the queue.
  // le_ext[j+1] is le_s2[j], le_ext[0] stands for the slot before the head
  generate
    for (g = 0; g < CANQ_DEPTH; g = g + 1) begin : g_entry
      reg  [SLOT_BITS-1:0] stay_slot;
      reg  [SLOT_BITS-1:0] pop_slot;
      wire [SLOT_BITS-1:0] next_slot;
      wire [SLOT_BITS-1:0] below;
      wire [SLOT_BITS-1:0] here;
      wire [SLOT_BITS-1:0] above;

      if (g == 0) begin : g_head
        assign below = slot_ext[0+:SLOT_BITS];
      end else begin : g_body
        assign below = slot_ext[(g-1)*SLOT_BITS+:SLOT_BITS];
      end
      assign here  = slot_ext[g*SLOT_BITS+:SLOT_BITS];
      assign above = slot_ext[(g+1)*SLOT_BITS+:SLOT_BITS];

      // no pop: the new entry goes after the run
      always @(*) begin
        if (q_valid[CANQ_DEPTH-1] || le_ext[g+1]) begin
          stay_slot = here;
        end else if (le_ext[g]) begin
          stay_slot = new_slot;
        end else begin
          stay_slot = below;
        end
      end

      // pop: the head leaves and the run is one shorter
      always @(*) begin
        if (le_ext[g+2]) begin
          pop_slot = above;
        end else if (le_ext[g+1] || (g == 0)) begin
          pop_slot = new_slot;
        end else begin
          pop_slot = here;
        end
      end

      assign next_slot = pop ? pop_slot : stay_slot;

      always @(posedge clk) begin
        high_lt_s2[g] <= next_slot[ENTRY_BITS+2] | ~in_valid_s1;
        high_eq_s2[g] <= next_slot[ENTRY_BITS+1];
        low_le_s2[g] <= next_slot[ENTRY_BITS];
        q_prio[g*CAN_PRIO_W+:CAN_PRIO_W] <= next_slot[CELL_IDX_W+:CAN_PRIO_W];
        q_handle[g*CELL_IDX_W+:CELL_IDX_W] <= next_slot[0+:CELL_IDX_W];
      end
    end
  endgenerate

  // occupancy
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_valid <= {CANQ_DEPTH{1'b0}};
    end else begin
      case ({
        ins_s2, pop
      })
        2'b10:   q_valid <= {q_valid[CANQ_DEPTH-2:0], 1'b1};
        2'b01:   q_valid <= {1'b0, q_valid[CANQ_DEPTH-1:1]};
        default: q_valid <= q_valid;
      endcase
    end
  end

  assign head_valid  = q_valid[0];
  assign head_prio   = q_prio[0+:CAN_PRIO_W];
  assign head_handle = q_handle[0+:CELL_IDX_W];

endmodule
