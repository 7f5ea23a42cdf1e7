module cvy_egr_eth_fetch_chk #(
    parameter CELL_DEPTH = 8,
    parameter DESC_DEPTH = 16
) (
    clk,
    rst_n,
    rd_req_valid,
    rd_req_ready,
    rd_req_cell,
    desc_req_valid,
    desc_req_ready,
    desc_req_handle,
    walk_valid,
    walk_ready,
    walk_handle,
    cell_res,
    cell_out,
    desc_res,
    desc_room,
    issue_state,
    issue_state_ref,
    idle,
    idle_ref,
    rd_rsp_valid,
    start_tunnel,
    tf_valid,
    tf_dropped
);

  `include "cvy_defs.vh"

  localparam CELL_RES_W = $clog2(CELL_DEPTH) + 1;
  localparam DESC_RES_W = $clog2(DESC_DEPTH) + 1;

  input logic clk;
  input logic rst_n;
  input logic rd_req_valid;
  input logic rd_req_ready;
  input logic [CELL_IDX_W-1:0] rd_req_cell;
  input logic desc_req_valid;
  input logic desc_req_ready;
  input logic [CELL_IDX_W-1:0] desc_req_handle;
  input logic walk_valid;
  input logic walk_ready;
  input logic [CELL_IDX_W-1:0] walk_handle;
  input logic [CELL_RES_W-1:0] cell_res;
  input logic [CELL_RES_W-1:0] cell_out;
  input logic [DESC_RES_W-1:0] desc_res;
  input logic desc_room;
  input logic issue_state;
  input logic issue_state_ref;
  input logic idle;
  input logic idle_ref;
  input logic rd_rsp_valid;
  input logic start_tunnel;
  input logic tf_valid;
  input logic tf_dropped;

  // requests held until taken
  a_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      rd_req_cell
  ));

  a_desc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_req_valid && !desc_req_ready |=> desc_req_valid && $stable(
      desc_req_handle
  ));

  a_walk_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_valid && !walk_ready |=> walk_valid && $stable(
      walk_handle
  ));

  // credits cover every response
  a_cell_credit :
  assert property (@(posedge clk) disable iff (!rst_n) cell_res <= CELL_DEPTH && cell_out <= cell_res);

  a_desc_credit :
  assert property (@(posedge clk) disable iff (!rst_n) desc_res <= DESC_DEPTH);

  // flags kept beside the state and the descriptor credit
  a_issue_state :
  assert property (@(posedge clk) disable iff (!rst_n) issue_state == issue_state_ref);

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) idle == idle_ref);

  a_desc_room :
  assert property (@(posedge clk) disable iff (!rst_n) desc_room == (desc_res != DESC_DEPTH));

  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rd_rsp_valid |-> cell_out != 0);

  a_tunnel_frame_ready :
  assert property (@(posedge clk) disable iff (!rst_n) start_tunnel |-> tf_valid && !tf_dropped);

endmodule

bind cvy_egr_eth_fetch cvy_egr_eth_fetch_chk #(
    .CELL_DEPTH(CELL_DEPTH),
    .DESC_DEPTH(DESC_DEPTH)
) u_fetch_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rd_req_valid(rd_req_valid),
    .rd_req_ready(rd_req_ready),
    .rd_req_cell(rd_req_cell),
    .desc_req_valid(desc_req_valid),
    .desc_req_ready(desc_req_ready),
    .desc_req_handle(desc_req_handle),
    .walk_valid(walk_valid),
    .walk_ready(walk_ready),
    .walk_handle(walk_handle),
    .cell_res(cell_res),
    .cell_out(cell_out),
    .desc_res(desc_res),
    .desc_room(desc_room),
    .issue_state(issue_state),
    .issue_state_ref(state == ST_PDU_ISSUE),
    .idle(idle),
    .idle_ref(state == ST_IDLE),
    .rd_rsp_valid(rd_rsp_valid),
    .start_tunnel(start_tunnel),
    .tf_valid(tf_valid),
    .tf_dropped(tf_dropped)
);
