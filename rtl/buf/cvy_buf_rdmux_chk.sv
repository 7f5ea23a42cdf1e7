module cvy_buf_rdmux_chk (
    clk,
    rst_n,
    egr_rd_req_valid,
    egr_rd_req_ready,
    egr_rd_req_cell,
    egr_rd_req_tag,
    buf_rd_rsp_valid,
    buf_rd_rsp_tag,
    mac_rd_req_valid,
    mac_rd_req_ready,
    mac_rd_req_cell,
    mac_rd_req_tag,
    buf_mac_rsp_valid,
    buf_mac_rsp_tag,
    mux_rd_req_valid,
    buf_rd_req_ready,
    mux_rd_req_cell,
    mux_rd_req_tag,
    buf_cell_rsp_valid,
    buf_cell_rsp_tag
);

  `include "cvy_defs.vh"

  localparam SHADOW_DEPTH = 16;
  localparam SHADOW_PTR_W = 4;

  input logic clk;
  input logic rst_n;
  input logic egr_rd_req_valid;
  input logic egr_rd_req_ready;
  input logic [CELL_IDX_W-1:0] egr_rd_req_cell;
  input logic [RD_TAG_W-1:0] egr_rd_req_tag;
  input logic buf_rd_rsp_valid;
  input logic [RD_TAG_W-1:0] buf_rd_rsp_tag;
  input logic mac_rd_req_valid;
  input logic mac_rd_req_ready;
  input logic [CELL_IDX_W-1:0] mac_rd_req_cell;
  input logic [RD_TAG_W-1:0] mac_rd_req_tag;
  input logic buf_mac_rsp_valid;
  input logic [RD_TAG_W-1:0] buf_mac_rsp_tag;
  input logic mux_rd_req_valid;
  input logic buf_rd_req_ready;
  input logic [CELL_IDX_W-1:0] mux_rd_req_cell;
  input logic [RD_TAG_W-1:0] mux_rd_req_tag;
  input logic buf_cell_rsp_valid;
  input logic [RD_TAG_W-1:0] buf_cell_rsp_tag;

  logic egr_xfer;
  logic mac_xfer;
  logic buf_xfer;

  assign egr_xfer = egr_rd_req_valid && egr_rd_req_ready;
  assign mac_xfer = mac_rd_req_valid && mac_rd_req_ready;
  assign buf_xfer = mux_rd_req_valid && buf_rd_req_ready;

  // reads in flight in the buffer: requester and tag, in request order
  logic shadow_mac[SHADOW_DEPTH];
  logic [RD_TAG_W-1:0] shadow_tag[SHADOW_DEPTH];
  logic [SHADOW_PTR_W-1:0] shadow_wr;
  logic [SHADOW_PTR_W-1:0] shadow_rd;
  logic [SHADOW_PTR_W:0] shadow_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_wr <= '0;
      shadow_rd <= '0;
      shadow_count <= '0;
    end else begin
      shadow_wr <= shadow_wr + SHADOW_PTR_W'(buf_xfer);
      shadow_rd <= shadow_rd + SHADOW_PTR_W'(buf_cell_rsp_valid);
      shadow_count <= shadow_count + (SHADOW_PTR_W + 1)'(buf_xfer) -
          (SHADOW_PTR_W + 1)'(buf_cell_rsp_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (buf_xfer) begin
      shadow_mac[shadow_wr] <= mac_xfer;
      shadow_tag[shadow_wr] <= mux_rd_req_tag;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_valid_known :
  assert property (!$isunknown(
      {egr_rd_req_valid, mac_rd_req_valid, mux_rd_req_valid, buf_rd_req_ready, buf_cell_rsp_valid}
  ))
  else $error("read port strobe unknown");

  // requests hold while they wait
  a_egr_stable :
  assert property (egr_rd_req_valid && !egr_rd_req_ready |=> egr_rd_req_valid && $stable(
      {egr_rd_req_cell, egr_rd_req_tag}
  ))
  else $error("egress read request changed before it was taken");

  a_mac_stable :
  assert property (mac_rd_req_valid && !mac_rd_req_ready |=> mac_rd_req_valid && $stable(
      {mac_rd_req_cell, mac_rd_req_tag}
  ))
  else $error("MAC read request changed before it was taken");

  a_buf_stable :
  assert property (mux_rd_req_valid && !buf_rd_req_ready |=> mux_rd_req_valid && $stable(
      {mux_rd_req_cell, mux_rd_req_tag}
  ))
  else $error("buffer read request changed before it was taken");

  // each transfer to the buffer is exactly one requester's, forwarded whole
  a_one_source :
  assert property (buf_xfer == (egr_xfer || mac_xfer) && !(egr_xfer && mac_xfer))
  else
    $error(
        "buffer transfer %0b, egress %0b, MAC %0b",
        $sampled(
            buf_xfer
        ),
        $sampled(
            egr_xfer
        ),
        $sampled(
            mac_xfer
        )
    );

  a_egr_forward :
  assert property (egr_xfer |-> mux_rd_req_cell == egr_rd_req_cell && mux_rd_req_tag == egr_rd_req_tag)
  else $error("egress request forwarded altered");

  a_mac_forward :
  assert property (mac_xfer |-> mux_rd_req_cell == mac_rd_req_cell && mux_rd_req_tag == mac_rd_req_tag)
  else $error("MAC request forwarded altered");

  // a requester that waits behind the other's transfer goes next
  a_egr_turn :
  assert property (mac_xfer && egr_rd_req_valid |=> !mac_xfer until egr_xfer)
  else $error("MAC read taken twice while the egress waited");

  a_mac_turn :
  assert property (egr_xfer && mac_rd_req_valid |=> !egr_xfer until mac_xfer)
  else $error("egress read taken twice while the MAC unit waited");

  // every buffer response goes to its requester, in request order
  a_rsp_expected :
  assert property (buf_cell_rsp_valid |-> shadow_count != 0)
  else $error("buffer response without a read in flight");

  a_rsp_tag :
  assert property (buf_cell_rsp_valid && shadow_count != 0 |-> buf_cell_rsp_tag == shadow_tag[shadow_rd])
  else
    $error(
        "buffer response tag %0d, oldest read has tag %0d",
        $sampled(
            buf_cell_rsp_tag
        ),
        $sampled(
            shadow_tag[shadow_rd]
        )
    );

  a_rsp_routed :
  assert property (buf_cell_rsp_valid && shadow_count != 0 |->
                   buf_mac_rsp_valid == shadow_mac[shadow_rd] && buf_rd_rsp_valid == !shadow_mac[shadow_rd])
  else
    $error(
        "buffer response for the %s sent to the wrong requester",
        $sampled(
            shadow_mac[shadow_rd]
        ) ? "MAC unit" : "egress"
    );

  a_rsp_only :
  assert property (!buf_cell_rsp_valid |-> !buf_rd_rsp_valid && !buf_mac_rsp_valid)
  else $error("response without a buffer response");

  a_rsp_tag_kept :
  assert property (buf_cell_rsp_valid |-> buf_rd_rsp_tag == buf_cell_rsp_tag && buf_mac_rsp_tag == buf_cell_rsp_tag)
  else $error("response tag altered");

  a_shadow_room :
  assert property (shadow_count < SHADOW_DEPTH)
  else $error("more reads in flight than the checker tracks");

endmodule

bind cvy_buf_rdmux cvy_buf_rdmux_chk u_cvy_buf_rdmux_chk (.*);
