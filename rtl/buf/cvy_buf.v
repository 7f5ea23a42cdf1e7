module cvy_buf (
    clk,
    rst_n,
    buf_init_done,
    buf_free_valid,
    buf_free_cell,
    buf_free_count,
    ing_free_pop,
    ing_cell_wr_valid,
    ing_cell_wr_ready,
    ing_cell_wr_cell,
    ing_cell_wr_data,
    ing_cell_wr_next,
    ing_desc_wr_valid,
    ing_desc_wr_handle,
    ing_desc_wr_data,
    ing_abort_valid,
    ing_abort_ready,
    ing_abort_handle,
    ing_abort_ncell,
    sta_ref_valid,
    sta_ref_handle,
    sta_ref_count,
    egr_ref_dec_valid,
    egr_ref_dec_ready,
    egr_ref_dec_handle,
    egr_ref_dec_count,
    egr_rd_req_valid,
    egr_rd_req_ready,
    egr_rd_req_cell,
    egr_rd_req_tag,
    buf_rd_rsp_valid,
    buf_rd_rsp_tag,
    buf_rd_rsp_data,
    buf_rd_rsp_next,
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
  output wire buf_init_done;
  output wire buf_free_valid;
  output wire [CELL_IDX_W-1:0] buf_free_cell;
  output wire [CELL_IDX_W:0] buf_free_count;
  input wire ing_free_pop;
  input wire ing_cell_wr_valid;
  output wire ing_cell_wr_ready;
  input wire [CELL_IDX_W-1:0] ing_cell_wr_cell;
  input wire [CELL_W-1:0] ing_cell_wr_data;
  input wire [CELL_IDX_W-1:0] ing_cell_wr_next;
  input wire ing_desc_wr_valid;
  input wire [CELL_IDX_W-1:0] ing_desc_wr_handle;
  input wire [DESC_W-1:0] ing_desc_wr_data;
  input wire ing_abort_valid;
  output wire ing_abort_ready;
  input wire [CELL_IDX_W-1:0] ing_abort_handle;
  input wire [NCELL_W-1:0] ing_abort_ncell;
  input wire sta_ref_valid;
  input wire [CELL_IDX_W-1:0] sta_ref_handle;
  input wire [PORT_W-1:0] sta_ref_count;
  input wire egr_ref_dec_valid;
  output wire egr_ref_dec_ready;
  input wire [CELL_IDX_W-1:0] egr_ref_dec_handle;
  input wire [PORT_W-1:0] egr_ref_dec_count;
  input wire egr_rd_req_valid;
  output wire egr_rd_req_ready;
  input wire [CELL_IDX_W-1:0] egr_rd_req_cell;
  input wire [RD_TAG_W-1:0] egr_rd_req_tag;
  output wire buf_rd_rsp_valid;
  output wire [RD_TAG_W-1:0] buf_rd_rsp_tag;
  output wire [CELL_W-1:0] buf_rd_rsp_data;
  output wire [CELL_IDX_W-1:0] buf_rd_rsp_next;
  input wire egr_desc_rd_valid;
  output wire egr_desc_rd_ready;
  input wire [CELL_IDX_W-1:0] egr_desc_rd_handle;
  input wire [RD_TAG_W-1:0] egr_desc_rd_tag;
  output wire buf_desc_rsp_valid;
  output wire [RD_TAG_W-1:0] buf_desc_rsp_tag;
  output wire [DESC_W-1:0] buf_desc_rsp_data;

  wire ref_init_done;
  wire free_init_done;
  wire link_wr_valid;
  wire [CELL_IDX_W-1:0] link_wr_cell;
  wire [CELL_IDX_W-1:0] link_wr_next;
  wire req_valid;
  wire [CELL_IDX_W-1:0] req_handle;
  wire [NCELL_W-1:0] req_ncell;
  wire set_rd_valid;
  wire [CELL_IDX_W-1:0] set_rd_handle;
  wire [LEN_W-1:0] set_rd_len;

  cvy_buf_cells u_cells (
      .clk(clk),
      .rst_n(rst_n),
      .ing_cell_wr_valid(ing_cell_wr_valid),
      .ing_cell_wr_ready(ing_cell_wr_ready),
      .ing_cell_wr_cell(ing_cell_wr_cell),
      .ing_cell_wr_data(ing_cell_wr_data),
      .ing_cell_wr_next(ing_cell_wr_next),
      .egr_rd_req_valid(egr_rd_req_valid),
      .egr_rd_req_ready(egr_rd_req_ready),
      .egr_rd_req_cell(egr_rd_req_cell),
      .egr_rd_req_tag(egr_rd_req_tag),
      .buf_rd_rsp_valid(buf_rd_rsp_valid),
      .buf_rd_rsp_tag(buf_rd_rsp_tag),
      .buf_rd_rsp_data(buf_rd_rsp_data),
      .buf_rd_rsp_next(buf_rd_rsp_next),
      .link_wr_valid(link_wr_valid),
      .link_wr_cell(link_wr_cell),
      .link_wr_next(link_wr_next)
  );

  cvy_buf_desc u_desc (
      .clk(clk),
      .rst_n(rst_n),
      .ing_desc_wr_valid(ing_desc_wr_valid),
      .ing_desc_wr_handle(ing_desc_wr_handle),
      .ing_desc_wr_data(ing_desc_wr_data),
      .egr_desc_rd_valid(egr_desc_rd_valid),
      .egr_desc_rd_ready(egr_desc_rd_ready),
      .egr_desc_rd_handle(egr_desc_rd_handle),
      .egr_desc_rd_tag(egr_desc_rd_tag),
      .buf_desc_rsp_valid(buf_desc_rsp_valid),
      .buf_desc_rsp_tag(buf_desc_rsp_tag),
      .buf_desc_rsp_data(buf_desc_rsp_data),
      .set_rd_valid(set_rd_valid),
      .set_rd_handle(set_rd_handle),
      .set_rd_len(set_rd_len)
  );

  cvy_buf_ref u_ref (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(ref_init_done),
      .ing_desc_wr_valid(ing_desc_wr_valid),
      .ing_desc_wr_handle(ing_desc_wr_handle),
      .ing_desc_wr_len(ing_desc_wr_data[DESC_LEN_LSB+:LEN_W]),
      .ing_abort_valid(ing_abort_valid),
      .ing_abort_ready(ing_abort_ready),
      .ing_abort_handle(ing_abort_handle),
      .ing_abort_ncell(ing_abort_ncell),
      .sta_ref_valid(sta_ref_valid),
      .sta_ref_handle(sta_ref_handle),
      .sta_ref_count(sta_ref_count),
      .set_rd_valid(set_rd_valid),
      .set_rd_handle(set_rd_handle),
      .set_rd_len(set_rd_len),
      .egr_ref_dec_valid(egr_ref_dec_valid),
      .egr_ref_dec_ready(egr_ref_dec_ready),
      .egr_ref_dec_handle(egr_ref_dec_handle),
      .egr_ref_dec_count(egr_ref_dec_count),
      .req_valid(req_valid),
      .req_handle(req_handle),
      .req_ncell(req_ncell)
  );

  cvy_buf_free u_free (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(free_init_done),
      .req_valid(req_valid),
      .req_handle(req_handle),
      .req_ncell(req_ncell),
      .link_wr_valid(link_wr_valid),
      .link_wr_cell(link_wr_cell),
      .link_wr_next(link_wr_next),
      .free_valid(buf_free_valid),
      .free_cell(buf_free_cell),
      .free_pop(ing_free_pop),
      .free_count(buf_free_count)
  );

  assign buf_init_done = free_init_done & ref_init_done;

endmodule
