module cvy_buf_cells (
    clk,
    rst_n,
    ing_cell_wr_valid,
    ing_cell_wr_ready,
    ing_cell_wr_cell,
    ing_cell_wr_data,
    ing_cell_wr_next,
    egr_rd_req_valid,
    egr_rd_req_ready,
    egr_rd_req_cell,
    egr_rd_req_tag,
    buf_rd_rsp_valid,
    buf_rd_rsp_tag,
    buf_rd_rsp_data,
    buf_rd_rsp_next,
    link_wr_valid,
    link_wr_cell,
    link_wr_next
);

  `include "cvy_defs.vh"

  // cell c lives in bank c[3:0], row c[11:4]
  localparam BANK_W = 4;
  localparam BANKS = 1 << BANK_W;
  localparam BANK_ROW_W = CELL_IDX_W - BANK_W;
  localparam BANK_DEPTH = 1 << BANK_ROW_W;
  localparam WR_W = CELL_IDX_W + CELL_W;
  localparam RD_W = CELL_IDX_W + RD_TAG_W;

  // 16 links fill three 64-bit register file columns exactly
  localparam LINK_LANES = 16;

  input wire clk;
  input wire rst_n;
  input wire ing_cell_wr_valid;
  output wire ing_cell_wr_ready;
  input wire [CELL_IDX_W-1:0] ing_cell_wr_cell;
  input wire [CELL_W-1:0] ing_cell_wr_data;
  input wire [CELL_IDX_W-1:0] ing_cell_wr_next;
  input wire egr_rd_req_valid;
  output wire egr_rd_req_ready;
  input wire [CELL_IDX_W-1:0] egr_rd_req_cell;
  input wire [RD_TAG_W-1:0] egr_rd_req_tag;
  output reg buf_rd_rsp_valid;
  output reg [RD_TAG_W-1:0] buf_rd_rsp_tag;
  output reg [CELL_W-1:0] buf_rd_rsp_data;
  output reg [CELL_IDX_W-1:0] buf_rd_rsp_next;
  output reg link_wr_valid;
  output reg [CELL_IDX_W-1:0] link_wr_cell;
  output reg [CELL_IDX_W-1:0] link_wr_next;

  // request buffers
  wire wr_valid_s1;
  wire [WR_W-1:0] wr_head_s1;
  wire [CELL_IDX_W-1:0] wr_cell_s1;
  wire [CELL_W-1:0] wr_data_s1;
  wire rd_valid_s1;
  wire [RD_W-1:0] rd_head_s1;
  wire [CELL_IDX_W-1:0] rd_cell_s1;
  wire [RD_TAG_W-1:0] rd_tag_s1;

  // arbitration
  reg prefer_wr;
  wire [BANK_W-1:0] wr_bank_s1;
  wire [BANK_W-1:0] rd_bank_s1;
  wire conflict_s1;
  wire wr_go_s1;
  wire rd_go_s1;

  // bank access
  reg [BANKS-1:0] wr_sel_s2;
  reg [BANKS-1:0] rd_sel_s2;
  reg [BANK_ROW_W-1:0] wr_row_s2;
  reg [BANK_ROW_W-1:0] rd_row_s2;
  reg [CELL_W-1:0] wr_data_s2;
  reg rd_valid_s2;
  reg [CELL_IDX_W-1:0] rd_cell_s2;
  reg [RD_TAG_W-1:0] rd_tag_s2;
  wire [BANKS*CELL_W-1:0] bank_rdata_s3;
  wire [CELL_IDX_W-1:0] link_rd_s3;

  // response
  reg rd_valid_s3;
  reg [BANKS-1:0] rd_sel_s3;
  reg [RD_TAG_W-1:0] rd_tag_s3;
  reg [CELL_W-1:0] rd_data_s3;
  integer bank_index;

  genvar bank;

  // links have a write port of their own, so they land one cycle after
  // the handshake whatever the bank arbitration does
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_wr_valid <= 1'b0;
    end else begin
      link_wr_valid <= ing_cell_wr_valid & ing_cell_wr_ready;
    end
  end

  always @(posedge clk) begin
    link_wr_cell <= ing_cell_wr_cell;
    link_wr_next <= ing_cell_wr_next;
  end

  cvy_buf_skid #(
      .WIDTH(WR_W)
  ) u_wr_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ing_cell_wr_valid),
      .in_ready(ing_cell_wr_ready),
      .in_data({ing_cell_wr_cell, ing_cell_wr_data}),
      .out_valid(wr_valid_s1),
      .out_ready(wr_go_s1),
      .out_data(wr_head_s1)
  );

  assign wr_cell_s1 = wr_head_s1[CELL_W+:CELL_IDX_W];
  assign wr_data_s1 = wr_head_s1[CELL_W-1:0];

  cvy_buf_skid #(
      .WIDTH(RD_W)
  ) u_rd_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(egr_rd_req_valid),
      .in_ready(egr_rd_req_ready),
      .in_data({egr_rd_req_tag, egr_rd_req_cell}),
      .out_valid(rd_valid_s1),
      .out_ready(rd_go_s1),
      .out_data(rd_head_s1)
  );

  assign rd_tag_s1 = rd_head_s1[CELL_IDX_W+:RD_TAG_W];
  assign rd_cell_s1 = rd_head_s1[CELL_IDX_W-1:0];

  // a write and a read to one bank: the side that lost the previous
  // conflict goes first, so a waiting head always goes in the next cycle
  assign wr_bank_s1 = wr_cell_s1[BANK_W-1:0];
  assign rd_bank_s1 = rd_cell_s1[BANK_W-1:0];
  assign conflict_s1 = wr_valid_s1 & rd_valid_s1 & (wr_bank_s1 == rd_bank_s1);
  assign wr_go_s1 = wr_valid_s1 & (~conflict_s1 | prefer_wr);
  assign rd_go_s1 = rd_valid_s1 & (~conflict_s1 | ~prefer_wr);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_wr <= 1'b0;
    end else if (conflict_s1) begin
      prefer_wr <= ~prefer_wr;
    end
  end

  // bank access
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_sel_s2   <= {BANKS{1'b0}};
      rd_sel_s2   <= {BANKS{1'b0}};
      rd_valid_s2 <= 1'b0;
    end else begin
      wr_sel_s2   <= wr_go_s1 ? ({{(BANKS - 1) {1'b0}}, 1'b1} << wr_bank_s1) : {BANKS{1'b0}};
      rd_sel_s2   <= rd_go_s1 ? ({{(BANKS - 1) {1'b0}}, 1'b1} << rd_bank_s1) : {BANKS{1'b0}};
      rd_valid_s2 <= rd_go_s1;
    end
  end

  always @(posedge clk) begin
    wr_row_s2  <= wr_cell_s1[CELL_IDX_W-1:BANK_W];
    rd_row_s2  <= rd_cell_s1[CELL_IDX_W-1:BANK_W];
    wr_data_s2 <= wr_data_s1;
    rd_cell_s2 <= rd_cell_s1;
    rd_tag_s2  <= rd_tag_s1;
  end

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire bank_en;
      wire [BANK_ROW_W-1:0] bank_addr;

      assign bank_en   = wr_sel_s2[bank] | rd_sel_s2[bank];
      assign bank_addr = wr_sel_s2[bank] ? wr_row_s2 : rd_row_s2;

      cvy_ram_sp #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(CELL_W)
      ) u_bank (
          .clk(clk),
          .en(bank_en),
          .we(wr_sel_s2[bank]),
          .addr(bank_addr),
          .wdata(wr_data_s2),
          .rdata(bank_rdata_s3[bank*CELL_W+:CELL_W])
      );
    end
  endgenerate

  // links as seen by egress
  cvy_ram_tp_packed #(
      .DEPTH(NUM_CELL),
      .WIDTH(CELL_IDX_W),
      .LANES(LINK_LANES)
  ) u_link_ram (
      .clk(clk),
      .rd_en(rd_valid_s2),
      .rd_addr(rd_cell_s2),
      .rd_data(link_rd_s3),
      .wr_en(link_wr_valid),
      .wr_addr(link_wr_cell),
      .wr_data(link_wr_next)
  );

  // response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_s3 <= 1'b0;
      rd_sel_s3 <= {BANKS{1'b0}};
      buf_rd_rsp_valid <= 1'b0;
    end else begin
      rd_valid_s3 <= rd_valid_s2;
      rd_sel_s3 <= rd_sel_s2;
      buf_rd_rsp_valid <= rd_valid_s3;
    end
  end

  always @(posedge clk) begin
    rd_tag_s3 <= rd_tag_s2;
  end

  always @* begin
    rd_data_s3 = {CELL_W{1'b0}};
    for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin
      rd_data_s3 = rd_data_s3 | (bank_rdata_s3[bank_index*CELL_W+:CELL_W] & {CELL_W{rd_sel_s3[bank_index]}});
    end
  end

  always @(posedge clk) begin
    buf_rd_rsp_tag  <= rd_tag_s3;
    buf_rd_rsp_data <= rd_data_s3;
    buf_rd_rsp_next <= link_rd_s3;
  end

endmodule
