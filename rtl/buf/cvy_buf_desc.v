module cvy_buf_desc (
    clk,
    rst_n,
    ing_desc_wr_valid,
    ing_desc_wr_handle,
    ing_desc_wr_data,
    egr_desc_rd_valid,
    egr_desc_rd_ready,
    egr_desc_rd_handle,
    egr_desc_rd_tag,
    buf_desc_rsp_valid,
    buf_desc_rsp_tag,
    buf_desc_rsp_data,
    set_rd_valid,
    set_rd_handle,
    set_rd_len
);

  `include "cvy_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire ing_desc_wr_valid;
  input wire [CELL_IDX_W-1:0] ing_desc_wr_handle;
  input wire [DESC_W-1:0] ing_desc_wr_data;
  input wire egr_desc_rd_valid;
  output wire egr_desc_rd_ready;
  input wire [CELL_IDX_W-1:0] egr_desc_rd_handle;
  input wire [RD_TAG_W-1:0] egr_desc_rd_tag;
  output reg buf_desc_rsp_valid;
  output reg [RD_TAG_W-1:0] buf_desc_rsp_tag;
  output reg [DESC_W-1:0] buf_desc_rsp_data;
  input wire set_rd_valid;
  input wire [CELL_IDX_W-1:0] set_rd_handle;
  output wire [LEN_W-1:0] set_rd_len;

  localparam RD_W = RD_TAG_W + CELL_IDX_W;
  localparam DESC_LANES = 16;

  reg wr_valid_s1;
  reg [CELL_IDX_W-1:0] wr_handle_s1;
  reg [DESC_W-1:0] wr_data_s1;
  wire rd_valid_s1;
  wire [RD_W-1:0] rd_head_s1;
  wire [CELL_IDX_W-1:0] rd_handle_s1;
  wire [RD_TAG_W-1:0] rd_tag_s1;
  wire rd_go_s1;
  reg rd_valid_s2;
  reg [RD_TAG_W-1:0] rd_tag_s2;
  wire [DESC_W-1:0] rd_data_s2;

  // The read port also serves the cell count of every commit, which cannot
  // wait, so an egress read stands aside in that cycle.
  cvy_buf_skid #(
      .WIDTH(RD_W)
  ) u_rd_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(egr_desc_rd_valid),
      .in_ready(egr_desc_rd_ready),
      .in_data({egr_desc_rd_tag, egr_desc_rd_handle}),
      .out_valid(rd_valid_s1),
      .out_ready(rd_go_s1),
      .out_data(rd_head_s1)
  );

  assign rd_tag_s1 = rd_head_s1[CELL_IDX_W+:RD_TAG_W];
  assign rd_handle_s1 = rd_head_s1[CELL_IDX_W-1:0];
  assign rd_go_s1 = rd_valid_s1 & ~set_rd_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_s1 <= 1'b0;
      rd_valid_s2 <= 1'b0;
      buf_desc_rsp_valid <= 1'b0;
    end else begin
      wr_valid_s1 <= ing_desc_wr_valid;
      rd_valid_s2 <= rd_go_s1;
      buf_desc_rsp_valid <= rd_valid_s2;
    end
  end

  always @(posedge clk) begin
    wr_handle_s1 <= ing_desc_wr_handle;
    wr_data_s1 <= ing_desc_wr_data;
    rd_tag_s2 <= rd_tag_s1;
    buf_desc_rsp_tag <= rd_tag_s2;
    buf_desc_rsp_data <= rd_data_s2;
  end

  cvy_ram_tp_packed #(
      .DEPTH(NUM_CELL),
      .WIDTH(DESC_W),
      .LANES(DESC_LANES)
  ) u_desc_ram (
      .clk(clk),
      .rd_en(set_rd_valid | rd_go_s1),
      .rd_addr(set_rd_valid ? set_rd_handle : rd_handle_s1),
      .rd_data(rd_data_s2),
      .wr_en(wr_valid_s1),
      .wr_addr(wr_handle_s1),
      .wr_data(wr_data_s1)
  );

  assign set_rd_len = rd_data_s2[DESC_LEN_LSB+:LEN_W];

endmodule
