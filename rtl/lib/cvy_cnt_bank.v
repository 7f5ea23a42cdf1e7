module cvy_cnt_bank (
    clk,
    rst_n,
    init_done,
    valid_s1,
    read_s1,
    clear_s1,
    bank_s1,
    index_s1,
    add_s1,
    read_s2,
    current_s2
);

  parameter DEPTH = 64;
  parameter HALF_W = 32;
  parameter LOW_ADD_W = 1;
  parameter HIGH_ADD_W = 1;
  parameter SUM_FIRST = 1;

  localparam INDEX_W = $clog2(DEPTH);
  localparam WORD_W = 2 * HALF_W;
  localparam ADD_W = LOW_ADD_W + HIGH_ADD_W;
  localparam [INDEX_W-1:0] LAST_INDEX = DEPTH - 1;

  input wire clk;
  input wire rst_n;
  output reg init_done;
  input wire valid_s1;
  input wire read_s1;
  input wire [1:0] clear_s1;
  input wire bank_s1;
  input wire [INDEX_W-1:0] index_s1;
  input wire [ADD_W-1:0] add_s1;
  output reg read_s2;
  output wire [WORD_W-1:0] current_s2;

  reg [INDEX_W-1:0] sweep_index;
  wire [1:0] ram_rd_en;

  reg valid_s2;
  reg [1:0] clear_s2;
  reg bank_s2;
  reg [INDEX_W-1:0] index_s2;
  reg [ADD_W-1:0] add_s2;
  reg forward_s3_s2;
  reg forward_s4_s2;
  wire [WORD_W-1:0] ram_rdata_s2[0:1];
  wire [WORD_W-1:0] sum_s2;
  reg [WORD_W-1:0] next_s2;

  reg valid_s3;
  reg bank_s3;
  reg [INDEX_W-1:0] index_s3;
  reg [WORD_W-1:0] value_s3;
  reg [WORD_W-1:0] value_s4;

  wire [1:0] ram_wr_en;
  wire [INDEX_W-1:0] ram_wr_addr;
  wire [WORD_W-1:0] ram_wr_data;

  // Each half adds its amount to its low bits and increments the bits above
  // beside that adder, taking the increment on the carry through an AND-OR.
  // Synthesis ripples the carry of a plain + through every bit, and it turns
  // a select of x + 1 and x back into x + carry. Both amounts must be
  // narrower than HALF_W.
  function [WORD_W-1:0] add_halves;
    input [WORD_W-1:0] value;
    input [ADD_W-1:0] amount;
    reg [LOW_ADD_W:0] low_bottom;
    reg [HIGH_ADD_W:0] high_bottom;
    reg [HALF_W-LOW_ADD_W-1:0] low_top;
    reg [HALF_W-HIGH_ADD_W-1:0] high_top;
    begin
      low_bottom = {1'b0, value[0+:LOW_ADD_W]} + {1'b0, amount[0+:LOW_ADD_W]};
      high_bottom = {1'b0, value[HALF_W+:HIGH_ADD_W]} + {1'b0, amount[LOW_ADD_W+:HIGH_ADD_W]};
      low_top = value[LOW_ADD_W+:HALF_W-LOW_ADD_W];
      high_top = value[HALF_W+HIGH_ADD_W+:HALF_W-HIGH_ADD_W];
      low_top = ({(HALF_W - LOW_ADD_W) {low_bottom[LOW_ADD_W]}} & (low_top + 1'b1))
          | ({(HALF_W - LOW_ADD_W) {!low_bottom[LOW_ADD_W]}} & low_top);
      high_top = ({(HALF_W - HIGH_ADD_W) {high_bottom[HIGH_ADD_W]}} & (high_top + 1'b1))
          | ({(HALF_W - HIGH_ADD_W) {!high_bottom[HIGH_ADD_W]}} & high_top);
      add_halves = {high_top, high_bottom[HIGH_ADD_W-1:0], low_top, low_bottom[LOW_ADD_W-1:0]};
    end
  endfunction

  // zero sweep of both banks after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_index <= {INDEX_W{1'b0}};
      init_done   <= 1'b0;
    end else if (!init_done) begin
      sweep_index <= sweep_index + 1'b1;
      if (sweep_index == LAST_INDEX) begin
        init_done <= 1'b1;
      end
    end
  end

  // Read stage. Forwarding compares the bank as well as the index, so an
  // update of the old bank still in flight after a swap reaches a read of
  // that bank and never the new live bank.
  assign ram_rd_en = {valid_s1 && bank_s1, valid_s1 && !bank_s1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      read_s2 <= 1'b0;
      forward_s3_s2 <= 1'b0;
      forward_s4_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
      read_s2 <= read_s1;
      forward_s3_s2 <= valid_s2 && (bank_s2 == bank_s1) && (index_s2 == index_s1);
      forward_s4_s2 <= valid_s3 && (bank_s3 == bank_s1) && (index_s3 == index_s1);
    end
  end

  always @(posedge clk) begin
    clear_s2 <= clear_s1;
    bank_s2  <= bank_s1;
    index_s2 <= index_s1;
    add_s2   <= add_s1;
  end

  // Modify stage. A read writes back its word with the cleared halves.
  assign current_s2 = forward_s3_s2 ? value_s3 : (forward_s4_s2 ? value_s4 : ram_rdata_s2[bank_s2]);

  // Wide amounts form the sums of every source side by side and let the
  // forwarding select among them, which keeps the select out of the adders'
  // path. Amounts of one bit per half are increments after the select
  // instead, which synthesizes shorter for the route counters.
  generate
    if (SUM_FIRST) begin : g_sum_first
      wire match_s2;
      wire match_s3;
      reg take_s4;
      reg take_ram;
      wire [WORD_W-1:0] sum_s3;
      wire [WORD_W-1:0] sum_s4;
      wire [WORD_W-1:0] sum_ram[0:1];

      // The select is an AND-OR over one-hot enables registered beside the
      // forward flags, with a sum for each bank. Synthesis turns a mux of
      // sums with a common amount into one adder behind the mux, which puts
      // the select and its fanout back into the loop through value_s3. The
      // bank is decoded after the register, because bank_s1 arrives late.
      assign match_s2 = valid_s2 && (bank_s2 == bank_s1) && (index_s2 == index_s1);
      assign match_s3 = valid_s3 && (bank_s3 == bank_s1) && (index_s3 == index_s1);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          take_s4  <= 1'b0;
          take_ram <= 1'b0;
        end else begin
          take_s4  <= !match_s2 && match_s3;
          take_ram <= !match_s2 && !match_s3;
        end
      end

      assign sum_s3 = add_halves(value_s3, add_s2);
      assign sum_s4 = add_halves(value_s4, add_s2);
      assign sum_ram[0] = add_halves(ram_rdata_s2[0], add_s2);
      assign sum_ram[1] = add_halves(ram_rdata_s2[1], add_s2);
      assign sum_s2 = ({WORD_W{forward_s3_s2}} & sum_s3) | ({WORD_W{take_s4}} & sum_s4)
          | ({WORD_W{take_ram && !bank_s2}} & sum_ram[0]) | ({WORD_W{take_ram && bank_s2}} & sum_ram[1]);
    end else begin : g_select_first
      wire [HALF_W-1:0] low;
      wire [HALF_W-1:0] high;

      assign low = current_s2[0+:HALF_W];
      assign high = current_s2[HALF_W+:HALF_W];
      assign sum_s2 = {add_s2[LOW_ADD_W] ? high + 1'b1 : high, add_s2[0] ? low + 1'b1 : low};
    end
  endgenerate

  always @(*) begin
    next_s2 = sum_s2;
    if (read_s2) begin
      next_s2 = current_s2;
      if (clear_s2[1]) begin
        next_s2[HALF_W+:HALF_W] = {HALF_W{1'b0}};
      end
      if (clear_s2[0]) begin
        next_s2[0+:HALF_W] = {HALF_W{1'b0}};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always @(posedge clk) begin
    bank_s3  <= bank_s2;
    index_s3 <= index_s2;
    value_s3 <= next_s2;
    value_s4 <= value_s3;
  end

  // write stage, shared with the sweep
  assign ram_wr_en   = init_done ? {valid_s3 && bank_s3, valid_s3 && !bank_s3} : 2'b11;
  assign ram_wr_addr = init_done ? index_s3 : sweep_index;
  assign ram_wr_data = init_done ? value_s3 : {WORD_W{1'b0}};

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      cvy_ram_tp #(
          .DEPTH(DEPTH),
          .WIDTH(WORD_W)
      ) u_count_ram (
          .clk(clk),
          .rd_en(ram_rd_en[bank]),
          .rd_addr(index_s1),
          .rd_data(ram_rdata_s2[bank]),
          .wr_en(ram_wr_en[bank]),
          .wr_addr(ram_wr_addr),
          .wr_data(ram_wr_data)
      );
    end
  endgenerate

endmodule
