module cvy_egr_can_queue (
    clk,
    rst_n,
    in_valid,
    in_prio,
    in_handle,
    pop,
    free_next,
    head_valid,
    head_prio,
    head_handle,
    drop_valid,
    drop_handle
);

  `include "cvy_defs.vh"

  localparam GROUP_ENTRIES = 4;
  localparam GROUPS = CANQ_DEPTH / GROUP_ENTRIES;
  localparam COPIES = 3;
  localparam LE_BIT = 0;
  localparam VALID_BIT = 1;
  localparam HANDLE_LSB = 2;
  localparam PRIO_LSB = HANDLE_LSB + CELL_IDX_W;
  localparam SLOT_BITS = PRIO_LSB + CAN_PRIO_W;
  localparam COPY_BITS = (SLOT_BITS + COPIES - 1) / COPIES;
  localparam TOP = CANQ_DEPTH - 1;

  input clk;
  input rst_n;
  input in_valid;
  input [CAN_PRIO_W-1:0] in_prio;
  input [CELL_IDX_W-1:0] in_handle;
  input pop;
  input free_next;
  output head_valid;
  output [CAN_PRIO_W-1:0] head_prio;
  output [CELL_IDX_W-1:0] head_handle;
  output drop_valid;
  output [CELL_IDX_W-1:0] drop_handle;

  // entry 0 is the head, valid bits fill from entry 0 upwards
  reg [CANQ_DEPTH-1:0] q_valid;
  reg [CANQ_DEPTH*CAN_PRIO_W-1:0] q_prio;
  reg [CANQ_DEPTH*CELL_IDX_W-1:0] q_handle;

  reg in_valid_s1;
  reg [CAN_PRIO_W-1:0] in_prio_s1;
  reg [CELL_IDX_W-1:0] in_handle_s1;

  reg in_valid_s2;
  reg [CAN_PRIO_W-1:0] in_prio_s2;
  reg [CELL_IDX_W-1:0] in_handle_s2;

  // Every entry loads its next slot under registered one-hot selects, one
  // copy per third of the slot, decided a cycle ahead. The pop, the full
  // queue and the s1 entry reach that decision through copies of their
  // sources, one per group of four entries, so that no select net fans out
  // to the whole queue. The copies carry keep, or synthesis joins them.
  (* keep *) reg [CANQ_DEPTH*COPIES-1:0] take_here;
  (* keep *) reg [CANQ_DEPTH*COPIES-1:0] take_new;
  (* keep *) reg [TOP*COPIES-1:0] take_above;
  (* keep *) reg [TOP*COPIES-1:0] take_below;

  (* keep *) reg [GROUPS*CAN_PRIO_W-1:0] key_s1;
  (* keep *) reg [GROUPS-1:0] pop_copy;
  (* keep *) reg [GROUPS-1:0] head_copy;
  (* keep *) reg [GROUPS-1:0] last_copy;
  (* keep *) reg [GROUPS-1:0] below_last_copy;
  (* keep *) reg [GROUPS-1:0] s2_copy;

  wire [CAN_PRIO_W-1:0] in_key;
  wire [GROUPS-1:0] new_le_s2;
  wire [CANQ_DEPTH*SLOT_BITS-1:0] slot;
  wire [CANQ_DEPTH*SLOT_BITS-1:0] slot_next;
  wire [CANQ_DEPTH+1:0] run_next;
  wire [GROUPS-1:0] pop_next;
  wire [GROUPS-1:0] full_next;
  wire [GROUPS-1:0] hold_next;

  genvar g;
  genvar b;

  // input stages
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_s1 <= 1'b0;
      in_valid_s2 <= 1'b0;
    end else begin
      in_valid_s1 <= in_valid;
      in_valid_s2 <= in_valid_s1;
    end
  end

  // An empty s1 compares as the largest value, so every valid entry counts
  // as at or below it and nothing moves but for a pop.
  assign in_key = in_prio | {CAN_PRIO_W{~in_valid}};

  always @(posedge clk) begin
    in_prio_s1   <= in_prio;
    in_handle_s1 <= in_handle;
    in_prio_s2   <= in_prio_s1;
    in_handle_s2 <= in_handle_s1;
    key_s1       <= {GROUPS{in_key}};
  end

  // The s2 entry is compared with s1 from registers, as every slot is. A
  // compare on the ports' side of s1 would sit behind the hold buffers of
  // the inputs in layout.
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_new_le
      assign new_le_s2[g] = in_prio_s2 <= key_s1[g*CAN_PRIO_W+:CAN_PRIO_W];
    end
  endgenerate

  // insert or drop
  assign drop_valid  = in_valid_s2 & q_valid[TOP] & ~pop;
  assign drop_handle = in_handle_s2;

  // slots: priority, handle, valid, compare against s1
  generate
    for (g = 0; g < CANQ_DEPTH; g = g + 1) begin : g_slot
      assign slot[g*SLOT_BITS+:SLOT_BITS] = {
        q_prio[g*CAN_PRIO_W+:CAN_PRIO_W],
        q_handle[g*CELL_IDX_W+:CELL_IDX_W],
        q_valid[g],
        q_prio[g*CAN_PRIO_W+:CAN_PRIO_W] <= key_s1[(g/GROUP_ENTRIES)*CAN_PRIO_W+:CAN_PRIO_W]
      };
    end
  endgenerate

  // next occupancy and pop, per group
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      assign pop_next[g]  = (head_copy[g] | s2_copy[g]) & free_next;
      assign full_next[g] = pop_copy[g] ? (last_copy[g] & s2_copy[g]) :
          (last_copy[g] | (below_last_copy[g] & s2_copy[g]));
      assign hold_next[g] = ~pop_next[g] & full_next[g];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_copy <= {GROUPS{1'b0}};
      head_copy <= {GROUPS{1'b0}};
      last_copy <= {GROUPS{1'b0}};
      below_last_copy <= {GROUPS{1'b0}};
      s2_copy <= {GROUPS{1'b0}};
    end else begin
      pop_copy <= pop_next;
      head_copy <= {GROUPS{slot_next[VALID_BIT]}};
      last_copy <= {GROUPS{slot_next[TOP*SLOT_BITS+VALID_BIT]}};
      below_last_copy <= {GROUPS{slot_next[(TOP-1)*SLOT_BITS+VALID_BIT]}};
      s2_copy <= {GROUPS{in_valid_s1}};
    end
  end

  // Next cycle's run of entries at or below in_prio_s1, from the head. A
  // full queue that will not pop holds, so its run is forced whole.
  // run_next[g+1] belongs to entry g, run_next[0] to the slot before the head
  assign run_next[0] = 1'b1;
  assign run_next[CANQ_DEPTH+1] = 1'b0;

  generate
    for (g = 0; g < CANQ_DEPTH; g = g + 1) begin : g_entry
      localparam GROUP = g / GROUP_ENTRIES;
      wire [COPIES-1:0] use_above;
      wire [COPIES-1:0] use_below;
      wire [SLOT_BITS-1:0] above;
      wire [SLOT_BITS-1:0] below;
      wire [SLOT_BITS-1:0] here;
      wire [SLOT_BITS-1:0] next_slot;
      wire [SLOT_BITS-1:0] new_slot;
      wire run_above;
      wire run_here;
      wire run_below;
      wire pop_here;

      assign here = slot[g*SLOT_BITS+:SLOT_BITS];
      assign new_slot = {in_prio_s2, in_handle_s2, s2_copy[GROUP], new_le_s2[GROUP]};

      if (g < TOP) begin : g_above
        assign above = slot[(g+1)*SLOT_BITS+:SLOT_BITS];
        assign use_above = take_above[g*COPIES+:COPIES];
      end else begin : g_top
        assign above = {SLOT_BITS{1'b0}};
        assign use_above = {COPIES{1'b0}};
      end

      if (g > 0) begin : g_below
        assign below = slot[(g-1)*SLOT_BITS+:SLOT_BITS];
        assign use_below = take_below[(g-1)*COPIES+:COPIES];
      end else begin : g_head
        assign below = {SLOT_BITS{1'b0}};
        assign use_below = {COPIES{1'b0}};
      end

      // one-hot slot select
      for (b = 0; b < SLOT_BITS; b = b + 1) begin : g_bit
        localparam COPY = b / COPY_BITS;
        assign next_slot[b] = (use_above[COPY] & above[b]) | (take_here[g*COPIES+COPY] & here[b]) |
            (use_below[COPY] & below[b]) | (take_new[g*COPIES+COPY] & new_slot[b]);
      end

      assign slot_next[g*SLOT_BITS+:SLOT_BITS] = next_slot;
      assign run_next[g+1] = hold_next[GROUP] | (next_slot[VALID_BIT] & next_slot[LE_BIT]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          q_valid[g] <= 1'b0;
        end else begin
          q_valid[g] <= next_slot[VALID_BIT];
        end
      end

      always @(posedge clk) begin
        q_prio[g*CAN_PRIO_W+:CAN_PRIO_W]   <= next_slot[PRIO_LSB+:CAN_PRIO_W];
        q_handle[g*CELL_IDX_W+:CELL_IDX_W] <= next_slot[HANDLE_LSB+:CELL_IDX_W];
      end

      // selects for the next cycle
      // pop: the head leaves and the run is one shorter
      // no pop: the new entry goes after the run
      assign run_above = run_next[g+2];
      assign run_here  = run_next[g+1];
      assign run_below = run_next[g];
      assign pop_here  = pop_next[GROUP];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          take_here[g*COPIES+:COPIES] <= {COPIES{1'b0}};
          take_new[g*COPIES+:COPIES]  <= {COPIES{g == 0}};
        end else begin
          take_here[g*COPIES+:COPIES] <= {COPIES{pop_here ? (~run_above & ~run_here & (g != 0)) :
              run_here}};
          take_new[g*COPIES+:COPIES] <= {COPIES{pop_here ? (~run_above & (run_here | (g == 0))) :
              (~run_here & run_below)}};
        end
      end

      if (g < TOP) begin : g_take_above
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            take_above[g*COPIES+:COPIES] <= {COPIES{1'b0}};
          end else begin
            take_above[g*COPIES+:COPIES] <= {COPIES{pop_here & run_above}};
          end
        end
      end

      if (g > 0) begin : g_take_below
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            take_below[(g-1)*COPIES+:COPIES] <= {COPIES{1'b1}};
          end else begin
            take_below[(g-1)*COPIES+:COPIES] <= {COPIES{~pop_here & ~run_below}};
          end
        end
      end
    end
  endgenerate

  assign head_valid  = q_valid[0];
  assign head_prio   = q_prio[0+:CAN_PRIO_W];
  assign head_handle = q_handle[0+:CELL_IDX_W];

endmodule
