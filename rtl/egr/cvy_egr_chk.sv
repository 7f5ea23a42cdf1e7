module cvy_egr_chk (
    clk,
    rst_n,
    egr_init_done,
    rel_enq_valid,
    buf_rd_rsp_valid,
    buf_rd_rsp_tag,
    buf_desc_rsp_valid,
    buf_desc_rsp_tag,
    egr_rd_req_valid,
    egr_rd_req_tag,
    egr_desc_rd_valid,
    egr_desc_rd_tag
);

  `include "cvy_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic egr_init_done;
  input logic [NUM_PORT-1:0] rel_enq_valid;
  input logic buf_rd_rsp_valid;
  input logic [RD_TAG_W-1:0] buf_rd_rsp_tag;
  input logic buf_desc_rsp_valid;
  input logic [RD_TAG_W-1:0] buf_desc_rsp_tag;
  input logic egr_rd_req_valid;
  input logic [RD_TAG_W-1:0] egr_rd_req_tag;
  input logic egr_desc_rd_valid;
  input logic [RD_TAG_W-1:0] egr_desc_rd_tag;

  a_init_held :
  assert property (@(posedge clk) disable iff (!rst_n) egr_init_done |=> egr_init_done);

  a_rd_tag :
  assert property (@(posedge clk) disable iff (!rst_n) egr_rd_req_valid |-> egr_rd_req_tag < NUM_PORT);

  a_desc_tag :
  assert property (@(posedge clk) disable iff (!rst_n) egr_desc_rd_valid |-> egr_desc_rd_tag < NUM_PORT);

  // responses only for tags the unit hands out
  a_rd_rsp_tag :
  assert property (@(posedge clk) disable iff (!rst_n) buf_rd_rsp_valid |-> buf_rd_rsp_tag < NUM_PORT);

  a_desc_rsp_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      buf_desc_rsp_valid |-> buf_desc_rsp_tag < NUM_PORT);

  a_known_enqueue :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(rel_enq_valid));

endmodule

bind cvy_egr cvy_egr_chk u_egr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .egr_init_done(egr_init_done),
    .rel_enq_valid(rel_enq_valid),
    .buf_rd_rsp_valid(buf_rd_rsp_valid),
    .buf_rd_rsp_tag(buf_rd_rsp_tag),
    .buf_desc_rsp_valid(buf_desc_rsp_valid),
    .buf_desc_rsp_tag(buf_desc_rsp_tag),
    .egr_rd_req_valid(egr_rd_req_valid),
    .egr_rd_req_tag(egr_rd_req_tag),
    .egr_desc_rd_valid(egr_desc_rd_valid),
    .egr_desc_rd_tag(egr_desc_rd_tag)
);
