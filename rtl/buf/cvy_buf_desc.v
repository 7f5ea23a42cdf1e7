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
    buf_desc_rsp_data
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

  reg wr_valid_s1;
  reg [CELL_IDX_W-1:0] wr_handle_s1;
  reg [DESC_W-1:0] wr_data_s1;
  reg rd_valid_s1;
  reg [CELL_IDX_W-1:0] rd_handle_s1;
  reg [RD_TAG_W-1:0] rd_tag_s1;
  reg rd_valid_s2;
  reg [RD_TAG_W-1:0] rd_tag_s2;
  wire [DESC_W-1:0] rd_data_s2;

  // the RAM takes a read and a write every cycle
  assign egr_desc_rd_ready = 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_s1 <= 1'b0;
      rd_valid_s1 <= 1'b0;
      rd_valid_s2 <= 1'b0;
      buf_desc_rsp_valid <= 1'b0;
    end else begin
      wr_valid_s1 <= ing_desc_wr_valid;
      rd_valid_s1 <= egr_desc_rd_valid;
      rd_valid_s2 <= rd_valid_s1;
      buf_desc_rsp_valid <= rd_valid_s2;
    end
  end

  always @(posedge clk) begin
    wr_handle_s1 <= ing_desc_wr_handle;
    wr_data_s1 <= ing_desc_wr_data;
    rd_handle_s1 <= egr_desc_rd_handle;
    rd_tag_s1 <= egr_desc_rd_tag;
    rd_tag_s2 <= rd_tag_s1;
    buf_desc_rsp_tag <= rd_tag_s2;
    buf_desc_rsp_data <= rd_data_s2;
  end

  cvy_ram_tp #(
      .DEPTH(NUM_CELL),
      .WIDTH(DESC_W)
  ) u_desc_ram (
      .clk(clk),
      .rd_en(rd_valid_s1),
      .rd_addr(rd_handle_s1),
      .rd_data(rd_data_s2),
      .wr_en(wr_valid_s1),
      .wr_addr(wr_handle_s1),
      .wr_data(wr_data_s1)
  );

endmodule
