module cvy_sta_cnt (
    clk,
    rst_n,
    init_done,
    csr_cnt_snap,
    count_valid_s8,
    count_accept_s8,
    count_read_s8,
    count_index_s8,
    sta_cnt_swap,
    sta_cnt_rd_done,
    sta_cnt_rd_accept,
    sta_cnt_rd_drop
);

  `include "cvy_defs.vh"

  localparam [STATE_IDX_W-1:0] LAST_INDEX = NUM_STATE - 1;
  localparam COUNT_W = 32;
  localparam WORD_W = 2 * COUNT_W;
  localparam ACCEPT_LSB = 0;
  localparam DROP_LSB = COUNT_W;

  input wire clk;
  input wire rst_n;
  output reg init_done;
  input wire csr_cnt_snap;
  input wire count_valid_s8;
  input wire count_accept_s8;
  input wire count_read_s8;
  input wire [STATE_IDX_W-1:0] count_index_s8;
  output reg sta_cnt_swap;
  output reg sta_cnt_rd_done;
  output reg [COUNT_W-1:0] sta_cnt_rd_accept;
  output reg [COUNT_W-1:0] sta_cnt_rd_drop;

  reg [STATE_IDX_W-1:0] sweep_index;
  reg live_bank;
  reg snap_s8;

  wire valid_s8;
  wire bank_s8;
  wire [1:0] ram_rd_en;

  reg valid_s9;
  reg read_s9;
  reg accept_s9;
  reg bank_s9;
  reg [STATE_IDX_W-1:0] index_s9;
  reg forward_s10_s9;
  reg forward_s11_s9;
  wire [WORD_W-1:0] ram_rdata_s9[0:1];
  wire [WORD_W-1:0] current_s9;
  wire [COUNT_W-1:0] accept_count_s9;
  wire [COUNT_W-1:0] drop_count_s9;
  reg [WORD_W-1:0] next_s9;

  reg valid_s10;
  reg read_s10;
  reg bank_s10;
  reg [STATE_IDX_W-1:0] index_s10;
  reg [WORD_W-1:0] value_s10;
  reg [WORD_W-1:0] read_value_s10;

  reg [WORD_W-1:0] value_s11;

  wire [1:0] ram_wr_en;
  wire [STATE_IDX_W-1:0] ram_wr_addr;
  wire [WORD_W-1:0] ram_wr_data;

  // zero sweep of both banks after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_index <= {STATE_IDX_W{1'b0}};
      init_done   <= 1'b0;
    end else if (!init_done) begin
      sweep_index <= sweep_index + 1'b1;
      if (sweep_index == LAST_INDEX) begin
        init_done <= 1'b1;
      end
    end
  end

  // Bank swap. The update in the read stage when the swap is taken still
  // counts in the old bank, and its event leaves the commit ports one cycle
  // before sta_cnt_swap.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_s8 <= 1'b0;
      live_bank <= 1'b0;
      sta_cnt_swap <= 1'b0;
    end else begin
      snap_s8 <= csr_cnt_snap;
      sta_cnt_swap <= snap_s8;
      if (snap_s8) begin
        live_bank <= !live_bank;
      end
    end
  end

  // read stage. Forwarding compares the bank as well as the index, so an
  // update to the old bank still in flight after a swap reaches a read of
  // the shadow bank and never the new live bank.
  assign valid_s8  = count_valid_s8 || count_read_s8;
  assign bank_s8   = count_read_s8 ? !live_bank : live_bank;
  assign ram_rd_en = {valid_s8 && bank_s8, valid_s8 && !bank_s8};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s9 <= 1'b0;
      read_s9 <= 1'b0;
      forward_s10_s9 <= 1'b0;
      forward_s11_s9 <= 1'b0;
    end else begin
      valid_s9 <= valid_s8;
      read_s9 <= count_read_s8;
      forward_s10_s9 <= valid_s9 && (bank_s9 == bank_s8) && (index_s9 == count_index_s8);
      forward_s11_s9 <= valid_s10 && (bank_s10 == bank_s8) && (index_s10 == count_index_s8);
    end
  end

  always @(posedge clk) begin
    accept_s9 <= count_accept_s8;
    bank_s9   <= bank_s8;
    index_s9  <= count_index_s8;
  end

  // modify stage: a read returns the counts and clears them
  assign current_s9 = forward_s10_s9 ? value_s10 :
      (forward_s11_s9 ? value_s11 : ram_rdata_s9[bank_s9]);
  assign accept_count_s9 = current_s9[ACCEPT_LSB+:COUNT_W];
  assign drop_count_s9 = current_s9[DROP_LSB+:COUNT_W];

  always @(*) begin
    next_s9 = current_s9;
    if (read_s9) begin
      next_s9 = {WORD_W{1'b0}};
    end else if (accept_s9) begin
      next_s9[ACCEPT_LSB+:COUNT_W] = accept_count_s9 + 1'b1;
    end else begin
      next_s9[DROP_LSB+:COUNT_W] = drop_count_s9 + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s10 <= 1'b0;
      read_s10  <= 1'b0;
    end else begin
      valid_s10 <= valid_s9;
      read_s10  <= read_s9;
    end
  end

  always @(posedge clk) begin
    bank_s10  <= bank_s9;
    index_s10 <= index_s9;
    value_s10 <= next_s9;
    value_s11 <= value_s10;
    if (read_s9) begin
      read_value_s10 <= current_s9;
    end
  end

  // write stage, shared with the sweep
  assign ram_wr_en   = init_done ? {valid_s10 && bank_s10, valid_s10 && !bank_s10} : 2'b11;
  assign ram_wr_addr = init_done ? index_s10 : sweep_index;
  assign ram_wr_data = init_done ? value_s10 : {WORD_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sta_cnt_rd_done   <= 1'b0;
      sta_cnt_rd_accept <= {COUNT_W{1'b0}};
      sta_cnt_rd_drop   <= {COUNT_W{1'b0}};
    end else begin
      sta_cnt_rd_done   <= read_s10;
      sta_cnt_rd_accept <= read_value_s10[ACCEPT_LSB+:COUNT_W];
      sta_cnt_rd_drop   <= read_value_s10[DROP_LSB+:COUNT_W];
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      cvy_ram_tp #(
          .DEPTH(NUM_STATE),
          .WIDTH(WORD_W)
      ) u_count_ram (
          .clk(clk),
          .rd_en(ram_rd_en[bank]),
          .rd_addr(count_index_s8),
          .rd_data(ram_rdata_s9[bank]),
          .wr_en(ram_wr_en[bank]),
          .wr_addr(ram_wr_addr),
          .wr_data(ram_wr_data)
      );
    end
  endgenerate

endmodule
