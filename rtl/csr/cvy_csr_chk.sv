module cvy_csr_chk (
    clk,
    rst_n,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pready,
    apb_prdata,
    apb_pslverr,
    irq,
    buf_init_done,
    lkp_init_done,
    sta_init_done,
    rel_init_done,
    egr_init_done,
    init_done,
    csr_tbl_valid,
    lkp_tbl_ready,
    csr_tbl_op,
    csr_tbl_target,
    csr_tbl_index,
    lkp_tbl_done,
    csr_st_valid,
    sta_st_ready,
    csr_st_op,
    csr_st_index,
    sta_st_done,
    csr_key_valid,
    mac_key_ready,
    csr_key_index,
    csr_key_value,
    mac_key_done,
    released,
    access_q,
    tbl_busy,
    st_busy,
    key_busy,
    irq_status_q,
    irq_enable_q,
    rd_hit,
    rd_data
);

  `include "cvy_defs.vh"
  `include "cvy_regs.vh"

  input logic clk;
  input logic rst_n;
  input logic apb_psel;
  input logic apb_penable;
  input logic apb_pwrite;
  input logic [APB_ADDR_W-1:0] apb_paddr;
  input logic apb_pready;
  input logic [APB_DATA_W-1:0] apb_prdata;
  input logic apb_pslverr;
  input logic irq;
  input logic buf_init_done;
  input logic lkp_init_done;
  input logic sta_init_done;
  input logic rel_init_done;
  input logic egr_init_done;
  input logic init_done;
  input logic csr_tbl_valid;
  input logic lkp_tbl_ready;
  input logic [TBL_OP_W-1:0] csr_tbl_op;
  input logic [TBL_TGT_W-1:0] csr_tbl_target;
  input logic [TBL_IDX_W-1:0] csr_tbl_index;
  input logic lkp_tbl_done;
  input logic csr_st_valid;
  input logic sta_st_ready;
  input logic [ST_OP_W-1:0] csr_st_op;
  input logic [STATE_IDX_W-1:0] csr_st_index;
  input logic sta_st_done;
  input logic csr_key_valid;
  input logic mac_key_ready;
  input logic [KEY_IDX_W-1:0] csr_key_index;
  input logic [KEY_VALUE_W-1:0] csr_key_value;
  input logic mac_key_done;
  input logic released;
  input logic access_q;
  input logic tbl_busy;
  input logic st_busy;
  input logic key_busy;
  input logic [31:0] irq_status_q;
  input logic [31:0] irq_enable_q;
  input logic rd_hit;
  input logic [APB_DATA_W-1:0] rd_data;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // apb: one wait state, the answer in the second access cycle
  one_wait_state :
  assert property (apb_psel && !apb_penable |=> !apb_pready ##1 apb_pready);
  ready_once :
  assert property (apb_pready |=> !apb_pready);
  ready_in_access :
  assert property (apb_pready |-> apb_psel && apb_penable);
  access_follows_setup :
  assert property (access_q == $past(apb_psel && !apb_penable) || $past(!rst_n));
  // the log pop acts in the setup phase and relies on the access phase following
  setup_then_access :
  assert property (apb_psel && !apb_penable |=> apb_psel && apb_penable && $stable(
      apb_pwrite
  ) && $stable(
      apb_paddr
  ));
  unmapped_reads_zero :
  assert property (!rd_hit |-> rd_data == '0);
  answer_in_access :
  assert property (!(apb_psel && apb_penable) |-> !apb_pslverr && apb_prdata == '0);
  // an answer to an access cycle still in reset is an error with no data
  answer_after_reset :
  assert property (apb_pready && !$past(released) |-> apb_pslverr && apb_prdata == '0);

  // init_done follows every unit one cycle later
  init_combined :
  assert property (init_done == $past(
      buf_init_done && lkp_init_done && sta_init_done && rel_init_done && egr_init_done
  ) || $past(
      !rst_n
  ));

  // command requests hold until taken, one command at a time
  tbl_hold :
  assert property (csr_tbl_valid && !lkp_tbl_ready |=> csr_tbl_valid && $stable(
      csr_tbl_op
  ) && $stable(
      csr_tbl_target
  ) && $stable(
      csr_tbl_index
  ));
  st_hold :
  assert property (csr_st_valid && !sta_st_ready |=> csr_st_valid && $stable(
      csr_st_op
  ) && $stable(
      csr_st_index
  ));
  tbl_request_busy :
  assert property (csr_tbl_valid |-> tbl_busy);
  st_request_busy :
  assert property (csr_st_valid |-> st_busy);
  tbl_done_expected :
  assert property (lkp_tbl_done |-> tbl_busy && !csr_tbl_valid);
  st_done_expected :
  assert property (sta_st_done |-> st_busy && !csr_st_valid);
  one_command :
  assert property (!(tbl_busy && st_busy));
  start_after_init :
  assert property ($rose(tbl_busy) || $rose(st_busy) || $rose(key_busy) |-> init_done);

  // key load: held until taken, busy until stored
  key_hold :
  assert property (csr_key_valid && !mac_key_ready |=> csr_key_valid && $stable(
      csr_key_index
  ) && $stable(
      csr_key_value
  ));
  key_request_busy :
  assert property (csr_key_valid |-> key_busy);
  key_done_expected :
  assert property (mac_key_done |-> key_busy && !csr_key_valid);

  // interrupt level
  irq_level :
  assert property (irq == $past(|(irq_status_q & irq_enable_q)));

endmodule

// the checker sees the unit's own reset, not the block pin
bind cvy_csr cvy_csr_chk u_csr_chk (
    .rst_n(local_rst_n),
    .*
);
