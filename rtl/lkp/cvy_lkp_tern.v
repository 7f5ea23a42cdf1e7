module cvy_lkp_tern (
    clk,
    rst_n,
    key_s1,
    wr_fields_en,
    wr_action_en,
    wr_index,
    wr_valid,
    wr_value,
    wr_mask,
    wr_action,
    rd_index,
    rd_valid,
    rd_value,
    rd_mask,
    rd_action,
    tn_hit_s5,
    tn_action_s5
);

  `include "cvy_defs.vh"

  localparam GROUP_SIZE = 8;
  localparam NUM_GROUP = TERN_ENTRIES / GROUP_SIZE;

  // source and type bits take part in every compare
  localparam [KEY_W-1:0] FORCED_MASK = {{KEY_TYPE_W{1'b1}}, {PORT_W{1'b1}}, {KEY_FIELD_W{1'b0}}};

  input wire clk;
  input wire rst_n;
  input wire [KEY_W-1:0] key_s1;
  input wire wr_fields_en;
  input wire wr_action_en;
  input wire [TERN_IDX_W-1:0] wr_index;
  input wire wr_valid;
  input wire [KEY_W-1:0] wr_value;
  input wire [KEY_W-1:0] wr_mask;
  input wire [ACT_W-1:0] wr_action;
  input wire [TERN_IDX_W-1:0] rd_index;
  output wire rd_valid;
  output wire [KEY_W-1:0] rd_value;
  output wire [KEY_W-1:0] rd_mask;
  output wire [ACT_W-1:0] rd_action;
  output reg tn_hit_s5;
  output reg [ACT_W-1:0] tn_action_s5;

  reg [TERN_ENTRIES-1:0] valid_q;
  reg [KEY_W-1:0] value_q[0:TERN_ENTRIES-1];
  reg [KEY_W-1:0] mask_q[0:TERN_ENTRIES-1];
  reg [ACT_W-1:0] action_q[0:TERN_ENTRIES-1];

  wire [TERN_ENTRIES-1:0] match_s1;
  reg [TERN_ENTRIES-1:0] hit_s2;
  wire [TERN_ENTRIES-1:0] first_in_group_s2;
  wire [NUM_GROUP-1:0] group_any_s2;
  reg [TERN_ENTRIES-1:0] first_in_group_s3;
  reg [NUM_GROUP-1:0] group_any_s3;
  wire [NUM_GROUP-1:0] group_first_s3;
  wire [TERN_ENTRIES-1:0] select_s3;
  reg [TERN_ENTRIES-1:0] select_s4;
  reg tn_hit_s4;
  reg [ACT_W-1:0] action_or_s4;

  integer entry_index;

  // table storage and compare
  genvar entry;
  generate
    for (entry = 0; entry < TERN_ENTRIES; entry = entry + 1) begin : g_entry
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q[entry] <= 1'b0;
        end else if (wr_fields_en && wr_index == entry) begin
          valid_q[entry] <= wr_valid;
        end
      end

      always @(posedge clk) begin
        if (wr_fields_en && wr_index == entry) begin
          value_q[entry] <= wr_value;
          mask_q[entry]  <= wr_mask;
        end
        if (wr_action_en && wr_index == entry) begin
          action_q[entry] <= wr_action;
        end
      end

      assign match_s1[entry] = valid_q[entry] &
          ~|((key_s1 ^ value_q[entry]) & (mask_q[entry] | FORCED_MASK));
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_s2 <= {TERN_ENTRIES{1'b0}};
    end else begin
      hit_s2 <= match_s1;
    end
  end

  // first hit inside each group of eight
  genvar group;
  genvar member;
  generate
    for (group = 0; group < NUM_GROUP; group = group + 1) begin : g_group
      assign group_any_s2[group] = |hit_s2[group*GROUP_SIZE+:GROUP_SIZE];
      for (member = 0; member < GROUP_SIZE; member = member + 1) begin : g_member
        if (member == 0) begin : g_head
          assign first_in_group_s2[group*GROUP_SIZE] = hit_s2[group*GROUP_SIZE];
        end else begin : g_tail
          assign first_in_group_s2[group*GROUP_SIZE+member] = hit_s2[group*GROUP_SIZE+member] &
              ~|hit_s2[group*GROUP_SIZE+:member];
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_in_group_s3 <= {TERN_ENTRIES{1'b0}};
      group_any_s3 <= {NUM_GROUP{1'b0}};
    end else begin
      first_in_group_s3 <= first_in_group_s2;
      group_any_s3 <= group_any_s2;
    end
  end

  // first group with a hit
  generate
    for (group = 0; group < NUM_GROUP; group = group + 1) begin : g_winner
      if (group == 0) begin : g_head
        assign group_first_s3[0] = group_any_s3[0];
      end else begin : g_tail
        assign group_first_s3[group] = group_any_s3[group] & ~|group_any_s3[group-1:0];
      end
      assign select_s3[group*GROUP_SIZE+:GROUP_SIZE] =
          first_in_group_s3[group*GROUP_SIZE+:GROUP_SIZE] & {GROUP_SIZE{group_first_s3[group]}};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_s4 <= {TERN_ENTRIES{1'b0}};
      tn_hit_s4 <= 1'b0;
      tn_hit_s5 <= 1'b0;
    end else begin
      select_s4 <= select_s3;
      tn_hit_s4 <= |group_any_s3;
      tn_hit_s5 <= tn_hit_s4;
    end
  end

  // action select, one-hot and-or
  always @* begin
    action_or_s4 = {ACT_W{1'b0}};
    for (entry_index = 0; entry_index < TERN_ENTRIES; entry_index = entry_index + 1) begin
      action_or_s4 = action_or_s4 | ({ACT_W{select_s4[entry_index]}} & action_q[entry_index]);
    end
  end

  always @(posedge clk) begin
    tn_action_s5 <= action_or_s4;
  end

  // command read
  assign rd_valid  = valid_q[rd_index];
  assign rd_value  = value_q[rd_index];
  assign rd_mask   = mask_q[rd_index];
  assign rd_action = action_q[rd_index];

endmodule
