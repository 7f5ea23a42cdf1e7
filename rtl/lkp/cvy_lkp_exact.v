module cvy_lkp_exact (
    clk,
    rst_n,
    key_valid_s1,
    key_s1,
    ram_cmd_en,
    ram_cmd_we,
    ram_cmd_row,
    ram_cmd_wdata,
    ram_rd_sel,
    ram_rd_entry,
    ex_hit_s5,
    ex_action_s5
);

  `include "cvy_defs.vh"
  `include "cvy_hash.vh"

  localparam NUM_SLOT = 4;

  input wire clk;
  input wire rst_n;
  input wire key_valid_s1;
  input wire [KEY_W-1:0] key_s1;
  input wire [NUM_SLOT-1:0] ram_cmd_en;
  input wire ram_cmd_we;
  input wire [ROW_W-1:0] ram_cmd_row;
  input wire [ENTRY_W-1:0] ram_cmd_wdata;
  input wire [1:0] ram_rd_sel;
  output reg [ENTRY_W-1:0] ram_rd_entry;
  output reg ex_hit_s5;
  output reg [ACT_W-1:0] ex_action_s5;

  wire [ROW_W-1:0] row0_s1;
  wire [ROW_W-1:0] row1_s1;
  wire [ENTRY_W-1:0] rdata_s2[0:NUM_SLOT-1];
  reg [KEY_W-1:0] key_s2;
  reg [NUM_SLOT-1:0] slot_hit_s3;
  reg [ACT_W-1:0] slot_action_s3[0:NUM_SLOT-1];
  reg ex_hit_s4;
  reg [ACT_W-1:0] ex_action_s4;
  reg [ACT_W-1:0] action_pick_s3;

  assign row0_s1 = cvy_hash0(key_s1);
  assign row1_s1 = cvy_hash1(key_s1);

  // one RAM per (way, slot), RAM k holds way k[1] slot k[0]
  genvar slot;
  generate
    for (slot = 0; slot < NUM_SLOT; slot = slot + 1) begin : g_slot
      wire ram_en;
      wire ram_we;
      wire [ROW_W-1:0] ram_addr;

      assign ram_en   = ram_cmd_en[slot] | key_valid_s1;
      assign ram_we   = ram_cmd_en[slot] & ram_cmd_we;
      assign ram_addr = ram_cmd_en[slot] ? ram_cmd_row : (slot >= 2 ? row1_s1 : row0_s1);

      cvy_ram_sp #(
          .DEPTH(EXACT_ROWS),
          .WIDTH(ENTRY_W)
      ) u_ram (
          .clk(clk),
          .en(ram_en),
          .we(ram_we),
          .addr(ram_addr),
          .wdata(ram_cmd_wdata),
          .rdata(rdata_s2[slot])
      );

      // compare
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_hit_s3[slot] <= 1'b0;
        end else begin
          slot_hit_s3[slot] <= rdata_s2[slot][ENTRY_VALID_BIT] &
              (rdata_s2[slot][ENTRY_KEY_LSB+:KEY_W] == key_s2);
        end
      end

      always @(posedge clk) begin
        slot_action_s3[slot] <= rdata_s2[slot][ENTRY_ACT_LSB+:ACT_W];
      end
    end
  endgenerate

  always @(posedge clk) begin
    key_s2 <= key_s1;
  end

  // command read data
  always @* begin
    ram_rd_entry = rdata_s2[ram_rd_sel];
  end

  // lowest (way, slot) wins
  always @* begin
    if (slot_hit_s3[0]) begin
      action_pick_s3 = slot_action_s3[0];
    end else if (slot_hit_s3[1]) begin
      action_pick_s3 = slot_action_s3[1];
    end else if (slot_hit_s3[2]) begin
      action_pick_s3 = slot_action_s3[2];
    end else begin
      action_pick_s3 = slot_action_s3[3];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ex_hit_s4 <= 1'b0;
      ex_hit_s5 <= 1'b0;
    end else begin
      ex_hit_s4 <= |slot_hit_s3;
      ex_hit_s5 <= ex_hit_s4;
    end
  end

  always @(posedge clk) begin
    ex_action_s4 <= action_pick_s3;
    ex_action_s5 <= ex_action_s4;
  end

endmodule
