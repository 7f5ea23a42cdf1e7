module cvy_lkp_chk (
    clk,
    rst_n,
    lkp_init_done,
    sta_lk_valid,
    lkp_lk_ready,
    sta_lk_key,
    sta_lk_tag,
    lkp_rsp_valid,
    lkp_rsp_tag,
    lkp_rsp_hit,
    lkp_rsp_action,
    csr_tbl_valid,
    lkp_tbl_ready,
    csr_tbl_op,
    csr_tbl_target,
    csr_tbl_index,
    csr_tbl_key,
    csr_tbl_mask,
    csr_tbl_action,
    lkp_tbl_done,
    key_valid_s1,
    ram_cmd_en
);

  `include "cvy_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic lkp_init_done;
  input logic sta_lk_valid;
  input logic lkp_lk_ready;
  input logic [KEY_W-1:0] sta_lk_key;
  input logic [TAG_W-1:0] sta_lk_tag;
  input logic lkp_rsp_valid;
  input logic [TAG_W-1:0] lkp_rsp_tag;
  input logic [HIT_W-1:0] lkp_rsp_hit;
  input logic [ACT_W-1:0] lkp_rsp_action;
  input logic csr_tbl_valid;
  input logic lkp_tbl_ready;
  input logic [TBL_OP_W-1:0] csr_tbl_op;
  input logic [TBL_TGT_W-1:0] csr_tbl_target;
  input logic [TBL_IDX_W-1:0] csr_tbl_index;
  input logic [KEY_W-1:0] csr_tbl_key;
  input logic [KEY_W-1:0] csr_tbl_mask;
  input logic [ACT_W-1:0] csr_tbl_action;
  input logic lkp_tbl_done;
  input logic key_valid_s1;
  input logic [3:0] ram_cmd_en;

  localparam int LATENCY = 6;

  logic key_accept;
  logic cmd_accept;
  logic cmd_open;

  assign key_accept = sta_lk_valid && lkp_lk_ready;
  assign cmd_accept = csr_tbl_valid && lkp_tbl_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_open <= 1'b0;
    end else if (cmd_accept) begin
      cmd_open <= 1'b1;
    end else if (lkp_tbl_done) begin
      cmd_open <= 1'b0;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // request side
  key_hold :
  assert property (sta_lk_valid && !lkp_lk_ready |=> sta_lk_valid && $stable(
      sta_lk_key
  ) && $stable(
      sta_lk_tag
  ));
  cmd_hold :
  assert property (csr_tbl_valid && !lkp_tbl_ready |=> csr_tbl_valid && $stable(
      csr_tbl_op
  ) && $stable(
      csr_tbl_target
  ) && $stable(
      csr_tbl_index
  ) && $stable(
      csr_tbl_key
  ) && $stable(
      csr_tbl_mask
  ) && $stable(
      csr_tbl_action
  ));

  // initialization
  closed_before_init :
  assert property (!lkp_init_done |-> !lkp_lk_ready && !lkp_tbl_ready);
  init_sticky :
  assert property (lkp_init_done |=> lkp_init_done);

  // keys pause for one cycle at a time
  pause_short :
  assert property (lkp_init_done && !lkp_lk_ready |=> lkp_lk_ready);
  pause_for_cmd :
  assert property (lkp_init_done && !lkp_lk_ready |-> cmd_open);

  // fixed latency, order, nothing unrequested
  result_follows :
  assert property (key_accept |-> ##LATENCY lkp_rsp_valid && lkp_rsp_tag == $past(
      sta_lk_tag, LATENCY
  ));
  result_requested :
  assert property (lkp_rsp_valid |-> $past(key_accept, LATENCY));
  result_known :
  assert property (lkp_rsp_valid |-> !$isunknown(lkp_rsp_hit) && !$isunknown(lkp_rsp_action));
  none_is_zero :
  assert property (lkp_rsp_valid && lkp_rsp_hit == HIT_NONE |-> lkp_rsp_action == '0);

  // commands
  cmd_single :
  assert property (cmd_accept |-> !cmd_open);
  done_once :
  assert property (lkp_tbl_done |-> cmd_open && !cmd_accept);
  ram_free :
  assert property (ram_cmd_en != '0 && lkp_init_done |-> !key_valid_s1);

endmodule

bind cvy_lkp cvy_lkp_chk u_lkp_chk (.*);
