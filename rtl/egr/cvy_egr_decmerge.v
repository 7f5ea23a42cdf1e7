module cvy_egr_decmerge (
    clk,
    rst_n,
    drop_valid,
    drop_handle,
    done_valid,
    done_handle,
    out_valid,
    out_ready,
    out_handle,
    out_count
);

  `include "cvy_defs.vh"

  parameter NUM = 20;

  // the table is split into groups of 64 handles
  localparam SLOT_W = 6;
  localparam SLOTS = 1 << SLOT_W;
  localparam GROUP_W = CELL_IDX_W - SLOT_W;
  localparam GROUPS = 1 << GROUP_W;
  localparam GROUP_BITS = NUM * SLOTS;
  localparam SCAN_W = (SLOTS > GROUPS) ? SLOTS : GROUPS;

  // the read row is merged over sets of eight groups before its register
  localparam SET_W = 3;
  localparam SETS = GROUPS >> SET_W;

  localparam OUT_DEPTH = 8;
  localparam OUT_PTR_W = 3;
  localparam OUT_USED_W = 4;
  localparam [OUT_USED_W-1:0] OUT_FULL = OUT_DEPTH;

  input wire clk;
  input wire rst_n;
  input wire [NUM-1:0] drop_valid;
  input wire [NUM*CELL_IDX_W-1:0] drop_handle;
  input wire [NUM-1:0] done_valid;
  input wire [NUM*CELL_IDX_W-1:0] done_handle;
  output wire out_valid;
  input wire out_ready;
  output wire [CELL_IDX_W-1:0] out_handle;
  output wire [PORT_W-1:0] out_count;

  // set decode
  wire [NUM*GROUPS-1:0] drop_group_hit;
  wire [NUM*SLOTS-1:0] drop_slot_hot;
  wire [NUM*GROUPS-1:0] done_group_hit;
  wire [NUM*SLOTS-1:0] done_slot_hot;

  // table views
  wire [GROUPS*SLOTS-1:0] slot_pending;
  wire [GROUPS-1:0] group_pending;
  wire [GROUPS*NUM-1:0] group_part;
  wire [GROUPS*SLOT_W-1:0] group_turn;

  // table clear after reset
  reg table_init;

  // pick stage
  reg [GROUPS-1:0] group_pending_q;
  reg [GROUPS-1:0] group_above;
  reg [GROUPS-1:0] group_above_pending_q;
  wire [GROUPS-1:0] group_above_next;
  wire [GROUPS-1:0] pick_upper;
  wire [GROUPS-1:0] pick_lowest;
  wire [GROUPS-1:0] pick_hot;
  wire pick;

  // view stage
  reg view_valid_s1;
  reg [GROUPS-1:0] view_hot_s1;
  reg [SLOTS-1:0] view_slots;
  reg [SLOT_W-1:0] view_turn;
  reg [SLOTS-1:0] view_upper;

  // find stage
  reg find_valid_s2;
  reg [GROUP_W-1:0] find_group_s2;
  reg [GROUPS-1:0] find_group_hot_s2;
  reg [SLOTS-1:0] find_slots_s2;
  reg [SLOTS-1:0] find_upper_s2;
  reg [SLOTS-1:0] find_skip_s2;
  reg find_after_read_s2;
  wire [SLOTS-1:0] find_free;
  wire [SLOTS-1:0] find_free_upper;
  wire [SLOTS-1:0] find_above;
  wire [SLOTS-1:0] find_hot;

  // read stage: the row is read and cleared at the same edge
  reg read_valid_s3;
  reg [GROUP_W-1:0] read_group_s3;
  reg [GROUPS-1:0] read_group_hot_s3;
  reg [SLOTS-1:0] read_hot_s3;
  wire [SLOT_W-1:0] read_slot_s3;

  // merge and count stages
  reg merge_valid_s4;
  reg [CELL_IDX_W-1:0] merge_handle_s4;
  reg [SETS*NUM-1:0] set_part;
  reg [SETS*NUM-1:0] merge_part_s4;
  reg [NUM-1:0] merge_bits_s4;
  reg count_valid_s5;
  reg [CELL_IDX_W-1:0] count_handle_s5;
  reg [NUM-1:0] count_bits_s5;
  wire [PORT_W-1:0] count_ones_s5;

  // output queue
  reg [OUT_DEPTH*CELL_IDX_W-1:0] out_fifo_handle;
  reg [OUT_DEPTH*PORT_W-1:0] out_fifo_count;
  reg [OUT_PTR_W-1:0] out_wr_ptr;
  reg [OUT_PTR_W-1:0] out_rd_ptr;
  reg [OUT_USED_W-1:0] out_used;
  reg [OUT_USED_W-1:0] reserved;
  wire [OUT_USED_W-1:0] reserved_less;
  wire room;
  wire out_push;
  wire out_pop;

  integer i;
  genvar d;
  genvar g;

  // Every position above the lowest set bit, so bits & ~above_first(bits)
  // keeps the lowest one. Groups and slots share it, and the bits past the
  // narrower of the two are dropped at its uses.
  function [SCAN_W-1:0] above_first;
    input [SCAN_W-1:0] bits;
    integer step;
    begin
      above_first = bits << 1;
      for (step = 1; step < SCAN_W; step = step * 2) begin
        above_first = above_first | (above_first << step);
      end
    end
  endfunction

  function [SLOTS-1:0] slots_above;
    input [SLOT_W-1:0] slot;
    integer k;
    begin
      slots_above = {SLOTS{1'b0}};
      for (k = 0; k < SLOTS; k = k + 1) begin
        slots_above[k] = (k > slot);
      end
    end
  endfunction

  function [GROUP_W-1:0] group_index;
    input [GROUPS-1:0] hot;
    integer k;
    begin
      group_index = {GROUP_W{1'b0}};
      for (k = 0; k < GROUPS; k = k + 1) begin
        if (hot[k]) begin
          group_index = group_index | k[GROUP_W-1:0];
        end
      end
    end
  endfunction

  function [SLOT_W-1:0] slot_index;
    input [SLOTS-1:0] hot;
    integer k;
    begin
      slot_index = {SLOT_W{1'b0}};
      for (k = 0; k < SLOTS; k = k + 1) begin
        if (hot[k]) begin
          slot_index = slot_index | k[SLOT_W-1:0];
        end
      end
    end
  endfunction

  // balanced tree, 20 bits in four fives
  function [PORT_W-1:0] ones;
    input [NUM-1:0] bits;
    reg [2:0] five0;
    reg [2:0] five1;
    reg [2:0] five2;
    reg [2:0] five3;
    begin
      five0 = {2'b00, bits[0]} + {2'b00, bits[1]} + {2'b00, bits[2]} + {2'b00, bits[3]} +
          {2'b00, bits[4]};
      five1 = {2'b00, bits[5]} + {2'b00, bits[6]} + {2'b00, bits[7]} + {2'b00, bits[8]} +
          {2'b00, bits[9]};
      five2 = {2'b00, bits[10]} + {2'b00, bits[11]} + {2'b00, bits[12]} + {2'b00, bits[13]} +
          {2'b00, bits[14]};
      five3 = {2'b00, bits[15]} + {2'b00, bits[16]} + {2'b00, bits[17]} + {2'b00, bits[18]} +
          {2'b00, bits[19]};
      ones = ({2'b00, five0} + {2'b00, five1}) + ({2'b00, five2} + {2'b00, five3});
    end
  endfunction

  // set decode, one group and one row per port
  generate
    for (d = 0; d < NUM; d = d + 1) begin : g_port
      wire [GROUP_W-1:0] drop_group;
      wire [ SLOT_W-1:0] drop_slot;
      wire [GROUP_W-1:0] done_group;
      wire [ SLOT_W-1:0] done_slot;

      assign drop_group = drop_handle[d*CELL_IDX_W+SLOT_W+:GROUP_W];
      assign drop_slot  = drop_handle[d*CELL_IDX_W+:SLOT_W];
      assign done_group = done_handle[d*CELL_IDX_W+SLOT_W+:GROUP_W];
      assign done_slot  = done_handle[d*CELL_IDX_W+:SLOT_W];

      for (g = 0; g < GROUPS; g = g + 1) begin : g_hit
        assign drop_group_hit[d*GROUPS+g] = drop_valid[d] && (drop_group == g);
        assign done_group_hit[d*GROUPS+g] = done_valid[d] && (done_group == g);
      end

      for (g = 0; g < SLOTS; g = g + 1) begin : g_slot
        assign drop_slot_hot[d*SLOTS+g] = (drop_slot == g);
        assign done_slot_hot[d*SLOTS+g] = (done_slot == g);
      end
    end
  endgenerate

  // The table has no asynchronous reset, to keep the reset net off its
  // 81,920 flops. It is cleared at the edges while table_init is set, and the
  // pick ignores it until then.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_init <= 1'b1;
    end else begin
      table_init <= 1'b0;
    end
  end

  // Pending table: one bit per egress and handle, set by the egress and
  // cleared when the row is read. An egress decrements a handle once, so a
  // bit is never set twice and the table cannot overflow.
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      reg [GROUP_BITS-1:0] bits;
      reg [SLOTS-1:0] any;
      reg [NUM-1:0] part;
      reg [SLOT_W-1:0] turn;
      wire [SLOTS-1:0] clear;
      integer k;

      assign clear = {SLOTS{table_init}} |
          ({SLOTS{read_valid_s3 & read_group_hot_s3[g]}} & read_hot_s3);

      always @(posedge clk) begin
        for (k = 0; k < NUM; k = k + 1) begin
          bits[k*SLOTS+:SLOTS] <= (bits[k*SLOTS+:SLOTS] & ~clear) |
              ({SLOTS{drop_group_hit[k*GROUPS+g]}} & drop_slot_hot[k*SLOTS+:SLOTS]) |
              ({SLOTS{done_group_hit[k*GROUPS+g]}} & done_slot_hot[k*SLOTS+:SLOTS]);
        end
      end

      always @* begin
        any = {SLOTS{1'b0}};
        for (k = 0; k < NUM; k = k + 1) begin
          any = any | bits[k*SLOTS+:SLOTS];
        end
      end

      always @* begin
        for (k = 0; k < NUM; k = k + 1) begin
          part[k] = read_group_hot_s3[g] & (|(bits[k*SLOTS+:SLOTS] & read_hot_s3));
        end
      end

      // next row of the group to look from
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          turn <= {SLOT_W{1'b0}};
        end else if (read_valid_s3 && read_group_hot_s3[g]) begin
          turn <= read_slot_s3;
        end
      end

      assign slot_pending[g*SLOTS+:SLOTS] = any;
      assign group_pending[g] = |any;
      assign group_part[g*NUM+:NUM] = part;
      assign group_turn[g*SLOT_W+:SLOT_W] = turn;
    end
  endgenerate

  // Credits for every stage and the output queue are counted in one
  // register, to keep the sum of the stage flags off the pick. An entry
  // gives its credit back when the find stage finds no row, when its row is
  // empty and when the queue pops it.
  assign reserved_less = reserved - {{(OUT_USED_W - 1) {1'b0}}, (find_valid_s2 && !(|find_free))} -
      {{(OUT_USED_W - 1) {1'b0}}, (count_valid_s5 && (count_bits_s5 == {NUM{1'b0}}))} -
      {{(OUT_USED_W - 1) {1'b0}}, out_pop};
  assign room = (reserved < OUT_FULL);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved <= {OUT_USED_W{1'b0}};
    end else begin
      reserved <= reserved_less + {{(OUT_USED_W - 1) {1'b0}}, pick};
    end
  end

  // Pick: round robin over groups with pending rows. The mask follows the
  // pick a cycle late to keep it off the arbiter's path, so a group is often
  // picked twice in a row, which the find stage allows for. The picked group
  // loads in every cycle and is read only under view_valid_s1.
  assign group_above_next = view_valid_s1 ? above_first(view_hot_s1) : group_above;
  assign pick_upper = group_above_pending_q & ~above_first(group_above_pending_q);
  assign pick_lowest = group_pending_q & ~above_first(group_pending_q);
  assign pick_hot = (|group_above_pending_q) ? pick_upper : pick_lowest;
  assign pick = room && (|group_pending_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_pending_q <= {GROUPS{1'b0}};
      group_above <= {GROUPS{1'b0}};
      group_above_pending_q <= {GROUPS{1'b0}};
      view_valid_s1 <= 1'b0;
      view_hot_s1 <= {GROUPS{1'b0}};
    end else begin
      group_pending_q <= table_init ? {GROUPS{1'b0}} : group_pending;
      view_valid_s1 <= pick;
      group_above <= group_above_next;
      group_above_pending_q <= table_init ? {GROUPS{1'b0}} : (group_pending & group_above_next);
      view_hot_s1 <= pick_hot;
    end
  end

  // view: the pending rows of the picked group
  always @* begin
    view_slots = {SLOTS{1'b0}};
    view_turn  = {SLOT_W{1'b0}};
    for (i = 0; i < GROUPS; i = i + 1) begin
      if (view_hot_s1[i]) begin
        view_slots = view_slots | slot_pending[i*SLOTS+:SLOTS];
        view_turn  = view_turn | group_turn[i*SLOT_W+:SLOT_W];
      end
    end
    view_upper = slots_above(view_turn);
  end

  // Rows already taken but not yet cleared in the view are skipped: the one
  // in the read stage now, and the one that the find stage takes now. The
  // second is flagged from the next value of read_valid_s3, which keeps that
  // flag's load off the find.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      find_valid_s2 <= 1'b0;
      find_group_s2 <= {GROUP_W{1'b0}};
      find_group_hot_s2 <= {GROUPS{1'b0}};
      find_slots_s2 <= {SLOTS{1'b0}};
      find_upper_s2 <= {SLOTS{1'b0}};
      find_skip_s2 <= {SLOTS{1'b0}};
      find_after_read_s2 <= 1'b0;
    end else begin
      find_valid_s2 <= view_valid_s1;
      find_group_s2 <= group_index(view_hot_s1);
      find_group_hot_s2 <= view_hot_s1;
      find_slots_s2 <= view_slots;
      find_upper_s2 <= view_upper;
      find_skip_s2 <= (read_valid_s3 && |(read_group_hot_s3 & view_hot_s1)) ? read_hot_s3 :
          {SLOTS{1'b0}};
      find_after_read_s2 <= find_valid_s2 && (|find_free) && |(find_group_hot_s2 & view_hot_s1);
    end
  end

  // find: the next pending row after the group's last one
  assign find_free = find_slots_s2 & ~find_skip_s2 & ~({SLOTS{find_after_read_s2}} & read_hot_s3);
  assign find_free_upper = find_free & find_upper_s2;
  assign find_above = find_free_upper & ~above_first(find_free_upper);
  assign find_hot = (|find_free_upper) ? find_above : (find_free & ~above_first(find_free));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s3 <= 1'b0;
      read_group_s3 <= {GROUP_W{1'b0}};
      read_group_hot_s3 <= {GROUPS{1'b0}};
      read_hot_s3 <= {SLOTS{1'b0}};
    end else begin
      read_valid_s3 <= find_valid_s2 && (|find_free);
      read_group_s3 <= find_group_s2;
      read_group_hot_s3 <= find_group_hot_s2;
      read_hot_s3 <= find_hot;
    end
  end

  assign read_slot_s3 = slot_index(read_hot_s3);

  // merge: the read row from its group, then its count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_valid_s4  <= 1'b0;
      merge_handle_s4 <= {CELL_IDX_W{1'b0}};
      merge_part_s4   <= {(SETS * NUM) {1'b0}};
      count_valid_s5  <= 1'b0;
      count_handle_s5 <= {CELL_IDX_W{1'b0}};
      count_bits_s5   <= {NUM{1'b0}};
    end else begin
      merge_valid_s4  <= read_valid_s3;
      merge_handle_s4 <= {read_group_s3, read_slot_s3};
      merge_part_s4   <= set_part;
      count_valid_s5  <= merge_valid_s4;
      count_handle_s5 <= merge_handle_s4;
      count_bits_s5   <= merge_bits_s4;
    end
  end

  always @* begin
    set_part = {(SETS * NUM) {1'b0}};
    for (i = 0; i < GROUPS; i = i + 1) begin
      set_part[(i>>SET_W)*NUM+:NUM] = set_part[(i>>SET_W)*NUM+:NUM] | group_part[i*NUM+:NUM];
    end
  end

  always @* begin
    merge_bits_s4 = {NUM{1'b0}};
    for (i = 0; i < SETS; i = i + 1) begin
      merge_bits_s4 = merge_bits_s4 | merge_part_s4[i*NUM+:NUM];
    end
  end

  assign count_ones_s5 = ones(count_bits_s5);
  assign out_push = count_valid_s5 && (count_bits_s5 != {NUM{1'b0}});

  // output queue
  assign out_pop = out_valid & out_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_wr_ptr <= {OUT_PTR_W{1'b0}};
      out_rd_ptr <= {OUT_PTR_W{1'b0}};
      out_used   <= {OUT_USED_W{1'b0}};
    end else begin
      if (out_push) begin
        out_wr_ptr <= out_wr_ptr + 1'b1;
      end
      if (out_pop) begin
        out_rd_ptr <= out_rd_ptr + 1'b1;
      end
      out_used <= out_used + {{(OUT_USED_W - 1) {1'b0}}, out_push} -
          {{(OUT_USED_W - 1) {1'b0}}, out_pop};
    end
  end

  always @(posedge clk) begin
    if (out_push) begin
      out_fifo_handle[out_wr_ptr*CELL_IDX_W+:CELL_IDX_W] <= count_handle_s5;
      out_fifo_count[out_wr_ptr*PORT_W+:PORT_W] <= count_ones_s5;
    end
  end

  assign out_valid  = out_used != {OUT_USED_W{1'b0}};
  assign out_handle = out_fifo_handle[out_rd_ptr*CELL_IDX_W+:CELL_IDX_W];
  assign out_count  = out_fifo_count[out_rd_ptr*PORT_W+:PORT_W];

endmodule
