module cvy_buf_chk (
    clk,
    rst_n,
    buf_free_valid,
    buf_free_count,
    ing_free_pop,
    ing_cell_wr_valid,
    ing_cell_wr_ready,
    ing_cell_wr_cell,
    ing_cell_wr_data,
    ing_cell_wr_next,
    ing_desc_wr_valid,
    ing_desc_wr_len,
    ing_abort_valid,
    ing_abort_ready,
    ing_abort_handle,
    ing_abort_ncell,
    sta_ref_valid,
    sta_ref_count,
    egr_ref_dec_valid,
    egr_ref_dec_ready,
    egr_ref_dec_handle,
    egr_ref_dec_count,
    egr_rd_req_valid,
    egr_rd_req_ready,
    egr_rd_req_cell,
    egr_rd_req_tag,
    egr_desc_rd_valid,
    egr_desc_rd_ready,
    egr_desc_rd_handle,
    egr_desc_rd_tag
);

  `include "cvy_defs.vh"

  // longest frame whose cell count fits the descriptor-derived count
  localparam MAX_LEN = ((1 << NCELL_W) - 1) * CELL_BYTES;

  input logic clk;
  input logic rst_n;
  input logic buf_free_valid;
  input logic [CELL_IDX_W:0] buf_free_count;
  input logic ing_free_pop;
  input logic ing_cell_wr_valid;
  input logic ing_cell_wr_ready;
  input logic [CELL_IDX_W-1:0] ing_cell_wr_cell;
  input logic [CELL_W-1:0] ing_cell_wr_data;
  input logic [CELL_IDX_W-1:0] ing_cell_wr_next;
  input logic ing_desc_wr_valid;
  input logic [LEN_W-1:0] ing_desc_wr_len;
  input logic ing_abort_valid;
  input logic ing_abort_ready;
  input logic [CELL_IDX_W-1:0] ing_abort_handle;
  input logic [NCELL_W-1:0] ing_abort_ncell;
  input logic sta_ref_valid;
  input logic [PORT_W-1:0] sta_ref_count;
  input logic egr_ref_dec_valid;
  input logic egr_ref_dec_ready;
  input logic [CELL_IDX_W-1:0] egr_ref_dec_handle;
  input logic [PORT_W-1:0] egr_ref_dec_count;
  input logic egr_rd_req_valid;
  input logic egr_rd_req_ready;
  input logic [CELL_IDX_W-1:0] egr_rd_req_cell;
  input logic [RD_TAG_W-1:0] egr_rd_req_tag;
  input logic egr_desc_rd_valid;
  input logic egr_desc_rd_ready;
  input logic [CELL_IDX_W-1:0] egr_desc_rd_handle;
  input logic [RD_TAG_W-1:0] egr_desc_rd_tag;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // free list head
  a_free_pop_valid :
  assert property (ing_free_pop |-> buf_free_valid)
  else $error("free list popped while empty");

  a_free_count_range :
  assert property (buf_free_count <= NUM_CELL)
  else $error("free count %0d above %0d", buf_free_count, NUM_CELL);

  // held requests stay unchanged until taken
  a_cell_wr_hold :
  assert property (ing_cell_wr_valid && !ing_cell_wr_ready |=> ing_cell_wr_valid && $stable(
      {ing_cell_wr_cell, ing_cell_wr_data, ing_cell_wr_next}
  ))
  else $error("cell write changed while waiting");

  a_abort_hold :
  assert property (ing_abort_valid && !ing_abort_ready |=> ing_abort_valid && $stable(
      {ing_abort_handle, ing_abort_ncell}
  ))
  else $error("abort changed while waiting");

  a_ref_dec_hold :
  assert property (egr_ref_dec_valid && !egr_ref_dec_ready |=> egr_ref_dec_valid && $stable(
      {egr_ref_dec_handle, egr_ref_dec_count}
  ))
  else $error("reference decrement changed while waiting");

  a_rd_req_hold :
  assert property (egr_rd_req_valid && !egr_rd_req_ready |=> egr_rd_req_valid && $stable(
      {egr_rd_req_cell, egr_rd_req_tag}
  ))
  else $error("cell read changed while waiting");

  a_desc_rd_hold :
  assert property (egr_desc_rd_valid && !egr_desc_rd_ready |=> egr_desc_rd_valid && $stable(
      {egr_desc_rd_handle, egr_desc_rd_tag}
  ))
  else $error("descriptor read changed while waiting");

  // values the buffer can represent
  a_ref_count_range :
  assert property (sta_ref_valid |-> sta_ref_count <= NUM_PORT)
  else $error("reference count %0d above %0d", sta_ref_count, NUM_PORT);

  a_dec_count_range :
  assert property (egr_ref_dec_valid |-> egr_ref_dec_count != 0 && egr_ref_dec_count <= NUM_PORT)
  else $error("reference decrement by %0d", $sampled(egr_ref_dec_count));

  a_desc_len_range :
  assert property (ing_desc_wr_valid |-> ing_desc_wr_len <= MAX_LEN)
  else $error("descriptor length %0d above %0d", ing_desc_wr_len, MAX_LEN);

endmodule

bind cvy_buf cvy_buf_chk u_cvy_buf_chk (
    .*,
    .ing_desc_wr_len(ing_desc_wr_data[DESC_LEN_LSB+:LEN_W])
);
