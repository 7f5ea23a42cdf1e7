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

  localparam COUNT_W = 32;
  localparam WORD_W = 2 * COUNT_W;
  localparam ACCEPT_LSB = 0;
  localparam DROP_LSB = COUNT_W;

  input wire clk;
  input wire rst_n;
  output wire init_done;
  input wire csr_cnt_snap;
  input wire count_valid_s8;
  input wire count_accept_s8;
  input wire count_read_s8;
  input wire [STATE_IDX_W-1:0] count_index_s8;
  output reg sta_cnt_swap;
  output reg sta_cnt_rd_done;
  output reg [COUNT_W-1:0] sta_cnt_rd_accept;
  output reg [COUNT_W-1:0] sta_cnt_rd_drop;

  reg live_bank;
  reg snap_s8;

  wire valid_s8;
  wire bank_s8;

  wire read_s9;
  wire [WORD_W-1:0] current_s9;

  reg read_s10;
  reg [WORD_W-1:0] read_value_s10;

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

  // An update adds one to its accept or its drop half. A read takes the
  // shadow bank, returns both halves and clears them.
  assign valid_s8 = count_valid_s8 || count_read_s8;
  assign bank_s8  = count_read_s8 ? !live_bank : live_bank;

  cvy_cnt_bank #(
      .DEPTH(NUM_STATE),
      .HALF_W(COUNT_W),
      .LOW_ADD_W(1),
      .HIGH_ADD_W(1),
      .SUM_FIRST(0)
  ) u_count_bank (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .valid_s1(valid_s8),
      .read_s1(count_read_s8),
      .clear_s1(2'b11),
      .bank_s1(bank_s8),
      .index_s1(count_index_s8),
      .add_s1({!count_accept_s8, count_accept_s8}),
      .read_s2(read_s9),
      .current_s2(current_s9)
  );

  // read result
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s10 <= 1'b0;
    end else begin
      read_s10 <= read_s9;
    end
  end

  always @(posedge clk) begin
    if (read_s9) begin
      read_value_s10 <= current_s9;
    end
  end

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

endmodule
