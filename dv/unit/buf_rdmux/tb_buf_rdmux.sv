module tb_buf_rdmux (
    input logic clk,
    input logic rst_n,
    output logic buf_init_done,
    output logic buf_free_valid,
    output logic [11:0] buf_free_cell,
    input logic ing_free_pop,
    input logic ing_cell_wr_valid,
    output logic ing_cell_wr_ready,
    input logic [11:0] ing_cell_wr_cell,
    input logic [255:0] ing_cell_wr_data,
    input logic [11:0] ing_cell_wr_next,
    input logic egr_rd_req_valid,
    output logic egr_rd_req_ready,
    input logic [11:0] egr_rd_req_cell,
    input logic [5:0] egr_rd_req_tag,
    output logic buf_rd_rsp_valid,
    output logic [5:0] buf_rd_rsp_tag,
    output logic [255:0] buf_rd_rsp_data,
    output logic [11:0] buf_rd_rsp_next,
    input logic mac_rd_req_valid,
    output logic mac_rd_req_ready,
    input logic [11:0] mac_rd_req_cell,
    input logic [5:0] mac_rd_req_tag,
    output logic buf_mac_rsp_valid,
    output logic [5:0] buf_mac_rsp_tag,
    output logic [255:0] buf_mac_rsp_data,
    output logic [11:0] buf_mac_rsp_next
);

  logic mux_rd_req_valid;
  logic buf_rd_req_ready;
  logic [11:0] mux_rd_req_cell;
  logic [5:0] mux_rd_req_tag;
  logic buf_cell_rsp_valid;
  logic [5:0] buf_cell_rsp_tag;
  logic [255:0] buf_cell_rsp_data;
  logic [11:0] buf_cell_rsp_next;

  cvy_buf u_buf (
      .clk(clk),
      .rst_n(rst_n),
      .buf_init_done(buf_init_done),
      .buf_free_valid(buf_free_valid),
      .buf_free_cell(buf_free_cell),
      .buf_free_count(),
      .ing_free_pop(ing_free_pop),
      .ing_cell_wr_valid(ing_cell_wr_valid),
      .ing_cell_wr_ready(ing_cell_wr_ready),
      .ing_cell_wr_cell(ing_cell_wr_cell),
      .ing_cell_wr_data(ing_cell_wr_data),
      .ing_cell_wr_next(ing_cell_wr_next),
      .ing_desc_wr_valid(1'b0),
      .ing_desc_wr_handle(12'd0),
      .ing_desc_wr_data('0),
      .ing_abort_valid(1'b0),
      .ing_abort_ready(),
      .ing_abort_handle(12'd0),
      .ing_abort_ncell('0),
      .sta_ref_valid(1'b0),
      .sta_ref_handle(12'd0),
      .sta_ref_count('0),
      .egr_ref_dec_valid(1'b0),
      .egr_ref_dec_ready(),
      .egr_ref_dec_handle(12'd0),
      .egr_ref_dec_count('0),
      .egr_rd_req_valid(mux_rd_req_valid),
      .egr_rd_req_ready(buf_rd_req_ready),
      .egr_rd_req_cell(mux_rd_req_cell),
      .egr_rd_req_tag(mux_rd_req_tag),
      .buf_rd_rsp_valid(buf_cell_rsp_valid),
      .buf_rd_rsp_tag(buf_cell_rsp_tag),
      .buf_rd_rsp_data(buf_cell_rsp_data),
      .buf_rd_rsp_next(buf_cell_rsp_next),
      .egr_desc_rd_valid(1'b0),
      .egr_desc_rd_ready(),
      .egr_desc_rd_handle(12'd0),
      .egr_desc_rd_tag(6'd0),
      .buf_desc_rsp_valid(),
      .buf_desc_rsp_tag(),
      .buf_desc_rsp_data()
  );

  cvy_buf_rdmux u_rdmux (
      .clk(clk),
      .rst_n(rst_n),
      .egr_rd_req_valid(egr_rd_req_valid),
      .egr_rd_req_ready(egr_rd_req_ready),
      .egr_rd_req_cell(egr_rd_req_cell),
      .egr_rd_req_tag(egr_rd_req_tag),
      .buf_rd_rsp_valid(buf_rd_rsp_valid),
      .buf_rd_rsp_tag(buf_rd_rsp_tag),
      .buf_rd_rsp_data(buf_rd_rsp_data),
      .buf_rd_rsp_next(buf_rd_rsp_next),
      .mac_rd_req_valid(mac_rd_req_valid),
      .mac_rd_req_ready(mac_rd_req_ready),
      .mac_rd_req_cell(mac_rd_req_cell),
      .mac_rd_req_tag(mac_rd_req_tag),
      .buf_mac_rsp_valid(buf_mac_rsp_valid),
      .buf_mac_rsp_tag(buf_mac_rsp_tag),
      .buf_mac_rsp_data(buf_mac_rsp_data),
      .buf_mac_rsp_next(buf_mac_rsp_next),
      .mux_rd_req_valid(mux_rd_req_valid),
      .buf_rd_req_ready(buf_rd_req_ready),
      .mux_rd_req_cell(mux_rd_req_cell),
      .mux_rd_req_tag(mux_rd_req_tag),
      .buf_cell_rsp_valid(buf_cell_rsp_valid),
      .buf_cell_rsp_tag(buf_cell_rsp_tag),
      .buf_cell_rsp_data(buf_cell_rsp_data),
      .buf_cell_rsp_next(buf_cell_rsp_next)
  );

endmodule
