module cvy_sta (
    clk,
    rst_n,
    sta_init_done,
    cfg_rate_mode,
    cfg_rate_cost,
    cfg_rate_burst,
    ing_key_valid,
    ing_key,
    ing_key_stamp,
    ing_pdu_valid,
    ing_pdu_handle_valid,
    ing_pdu_handle,
    ing_pdu_len,
    ing_pdu_reason,
    ing_end_valid,
    ing_end_reason,
    ing_end_stamp,
    sta_room,
    sta_lk_valid,
    lkp_lk_ready,
    sta_lk_key,
    sta_lk_tag,
    lkp_rsp_valid,
    lkp_rsp_tag,
    lkp_rsp_hit,
    lkp_rsp_action,
    csr_st_valid,
    sta_st_ready,
    csr_st_op,
    csr_st_index,
    csr_st_fresh,
    csr_st_rate_time,
    sta_st_done,
    sta_st_rd_fresh,
    sta_st_rd_rate_time,
    sta_st_rd_gen,
    sta_ref_valid,
    sta_ref_handle,
    sta_ref_count,
    sta_out_valid,
    sta_out_dest,
    sta_out_entry,
    sta_out_delayed,
    sta_out_delay_class,
    sta_out_stamp,
    sta_ev_valid,
    sta_ev_accept,
    sta_ev_reason,
    sta_ev_source,
    sta_ev_state_idx
);

  `include "cvy_defs.vh"

  localparam START_W = TIME_W - FRAC_W;
  localparam PROD_W = LEN_W + RATE_COST_W;

  input wire clk;
  input wire rst_n;
  output wire sta_init_done;
  input wire [NUM_PROF*RATE_MODE_W-1:0] cfg_rate_mode;
  input wire [NUM_PROF*RATE_COST_W-1:0] cfg_rate_cost;
  input wire [NUM_PROF*RATE_BURST_W-1:0] cfg_rate_burst;
  input wire [NUM_CHAN-1:0] ing_key_valid;
  input wire [NUM_CHAN*KEY_W-1:0] ing_key;
  input wire [NUM_CHAN*STAMP_W-1:0] ing_key_stamp;
  input wire [NUM_CHAN-1:0] ing_pdu_valid;
  input wire [NUM_CHAN-1:0] ing_pdu_handle_valid;
  input wire [NUM_CHAN*CELL_IDX_W-1:0] ing_pdu_handle;
  input wire [NUM_CHAN*LEN_W-1:0] ing_pdu_len;
  input wire [NUM_CHAN*REASON_W-1:0] ing_pdu_reason;
  input wire [NUM_CHAN-1:0] ing_end_valid;
  input wire [NUM_CHAN*REASON_W-1:0] ing_end_reason;
  input wire [NUM_CHAN*STAMP_W-1:0] ing_end_stamp;
  output wire [NUM_CHAN-1:0] sta_room;
  output wire sta_lk_valid;
  input wire lkp_lk_ready;
  output wire [KEY_W-1:0] sta_lk_key;
  output wire [TAG_W-1:0] sta_lk_tag;
  input wire lkp_rsp_valid;
  input wire [TAG_W-1:0] lkp_rsp_tag;
  input wire [HIT_W-1:0] lkp_rsp_hit;
  input wire [ACT_W-1:0] lkp_rsp_action;
  input wire csr_st_valid;
  output wire sta_st_ready;
  input wire [ST_OP_W-1:0] csr_st_op;
  input wire [STATE_IDX_W-1:0] csr_st_index;
  input wire [FRESH_W-1:0] csr_st_fresh;
  input wire [RATE_TIME_W-1:0] csr_st_rate_time;
  output wire sta_st_done;
  output wire [FRESH_W-1:0] sta_st_rd_fresh;
  output wire [RATE_TIME_W-1:0] sta_st_rd_rate_time;
  output wire [GEN_W-1:0] sta_st_rd_gen;
  output wire sta_ref_valid;
  output wire [CELL_IDX_W-1:0] sta_ref_handle;
  output wire [PORT_W-1:0] sta_ref_count;
  output wire sta_out_valid;
  output wire [NUM_PORT-1:0] sta_out_dest;
  output wire [ENQ_W-1:0] sta_out_entry;
  output wire sta_out_delayed;
  output wire [DELAY_CLASS_W-1:0] sta_out_delay_class;
  output wire [STAMP_W-1:0] sta_out_stamp;
  output wire sta_ev_valid;
  output wire sta_ev_accept;
  output wire [REASON_W-1:0] sta_ev_reason;
  output wire [PORT_W-1:0] sta_ev_source;
  output wire [STATE_IDX_W-1:0] sta_ev_state_idx;

  // per-channel queue signals
  wire [NUM_CHAN-1:0] lk_pending;
  wire [NUM_CHAN-1:0] lk_grant;
  wire [NUM_CHAN*ROQ_IDX_W-1:0] lk_entry;
  wire [NUM_CHAN*KEY_W-1:0] lk_key;
  wire [NUM_CHAN-1:0] res_valid;
  wire [NUM_CHAN-1:0] head_ready;
  wire [NUM_CHAN-1:0] cmt_grant;
  wire [NUM_CHAN*ROQ_IDX_W-1:0] head_entry;
  wire [NUM_CHAN*ROQ_IDX_W-1:0] head_end_idx;
  wire [NUM_CHAN-1:0] rd_en;
  wire [ROQ_IDX_W-1:0] rd_entry;
  wire [ROQ_IDX_W-1:0] rd_end_idx;
  wire [NUM_CHAN-1:0] rd_handle_valid;
  wire [NUM_CHAN*CELL_IDX_W-1:0] rd_handle;
  wire [NUM_CHAN*LEN_W-1:0] rd_len;
  wire [NUM_CHAN*REASON_W-1:0] rd_pdu_reason;
  wire [NUM_CHAN*REASON_W-1:0] rd_end_reason;
  wire [NUM_CHAN*STAMP_W-1:0] rd_end_stamp;
  wire [NUM_CHAN*START_W-1:0] rd_start;

  // key copy for commit
  wire kinfo_wr_en;
  wire [TAG_W-1:0] kinfo_wr_tag;
  wire [KEY_W-1:0] kinfo_wr_key;

  // route state operations
  wire op_valid_s5;
  wire op_cmd_s5;
  wire [ST_OP_W-1:0] op_code_s5;
  wire [STATE_IDX_W-1:0] op_index_s5;
  wire [GEN_W-1:0] op_gen_s5;
  wire [FRESH_W-1:0] op_fresh_s5;
  wire [RATE_TIME_W-1:0] op_time_s5;
  wire op_rate_s5;
  wire [START_W-1:0] op_start_s5;
  wire [PROD_W-1:0] op_cost_s5;
  wire [RATE_TIME_W-1:0] op_limit_s5;
  wire [RATE_TIME_W-1:0] op_ceiling_s5;
  wire [RATE_TIME_W-1:0] op_restart_s5;
  wire gen_ok_s7;
  wire rate_pass_s7;
  wire [STATE_W-1:0] value_s7;

  // the rate check keeps 48 bits of ns, enough for its modulo 2^64 time
  wire [NUM_CHAN-1:0] unused_stamp_bits;

  genvar chan;
  generate
    for (chan = 0; chan < NUM_CHAN; chan = chan + 1) begin : g_roq
      localparam [CHAN_W-1:0] CHAN_ID = chan;

      assign res_valid[chan] = lkp_rsp_valid && (lkp_rsp_tag[TAG_W-1:ROQ_IDX_W] == CHAN_ID);
      assign unused_stamp_bits[chan] = ^ing_key_stamp[chan*STAMP_W+START_W+:STAMP_W-START_W];

      cvy_sta_roq #(
          .DEPTH(chan == CHAN_CAN ? ROQ_CAN_DEPTH : ROQ_ETH_DEPTH)
      ) u_roq (
          .clk(clk),
          .rst_n(rst_n),
          .init_done(sta_init_done),
          .key_valid(ing_key_valid[chan]),
          .key(ing_key[chan*KEY_W+:KEY_W]),
          .key_start(ing_key_stamp[chan*STAMP_W+STAMP_NS_LSB+:START_W]),
          .pdu_valid(ing_pdu_valid[chan]),
          .pdu_handle_valid(ing_pdu_handle_valid[chan]),
          .pdu_handle(ing_pdu_handle[chan*CELL_IDX_W+:CELL_IDX_W]),
          .pdu_len(ing_pdu_len[chan*LEN_W+:LEN_W]),
          .pdu_reason(ing_pdu_reason[chan*REASON_W+:REASON_W]),
          .end_valid(ing_end_valid[chan]),
          .end_reason(ing_end_reason[chan*REASON_W+:REASON_W]),
          .end_stamp(ing_end_stamp[chan*STAMP_W+:STAMP_W]),
          .room(sta_room[chan]),
          .lk_pending(lk_pending[chan]),
          .lk_grant(lk_grant[chan]),
          .lk_entry(lk_entry[chan*ROQ_IDX_W+:ROQ_IDX_W]),
          .lk_key(lk_key[chan*KEY_W+:KEY_W]),
          .res_valid(res_valid[chan]),
          .cmt_ready(head_ready[chan]),
          .cmt_grant(cmt_grant[chan]),
          .cmt_entry(head_entry[chan*ROQ_IDX_W+:ROQ_IDX_W]),
          .cmt_end_idx(head_end_idx[chan*ROQ_IDX_W+:ROQ_IDX_W]),
          .cmt_rd_en(rd_en[chan]),
          .cmt_rd_entry(rd_entry),
          .cmt_rd_end_idx(rd_end_idx),
          .cmt_handle_valid(rd_handle_valid[chan]),
          .cmt_handle(rd_handle[chan*CELL_IDX_W+:CELL_IDX_W]),
          .cmt_len(rd_len[chan*LEN_W+:LEN_W]),
          .cmt_pdu_reason(rd_pdu_reason[chan*REASON_W+:REASON_W]),
          .cmt_end_reason(rd_end_reason[chan*REASON_W+:REASON_W]),
          .cmt_end_stamp(rd_end_stamp[chan*STAMP_W+:STAMP_W]),
          .cmt_start(rd_start[chan*START_W+:START_W])
      );
    end
  endgenerate

  cvy_sta_lkreq u_lkreq (
      .clk(clk),
      .rst_n(rst_n),
      .lk_pending(lk_pending),
      .lk_grant(lk_grant),
      .lk_entry(lk_entry),
      .lk_key(lk_key),
      .kinfo_wr_en(kinfo_wr_en),
      .kinfo_wr_tag(kinfo_wr_tag),
      .kinfo_wr_key(kinfo_wr_key),
      .sta_lk_valid(sta_lk_valid),
      .lkp_lk_ready(lkp_lk_ready),
      .sta_lk_key(sta_lk_key),
      .sta_lk_tag(sta_lk_tag)
  );

  cvy_sta_cmt u_cmt (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(sta_init_done),
      .cfg_rate_mode(cfg_rate_mode),
      .cfg_rate_cost(cfg_rate_cost),
      .cfg_rate_burst(cfg_rate_burst),
      .head_ready(head_ready),
      .head_entry(head_entry),
      .head_end_idx(head_end_idx),
      .cmt_grant(cmt_grant),
      .rd_en(rd_en),
      .rd_entry(rd_entry),
      .rd_end_idx(rd_end_idx),
      .rd_handle_valid(rd_handle_valid),
      .rd_handle(rd_handle),
      .rd_len(rd_len),
      .rd_pdu_reason(rd_pdu_reason),
      .rd_end_reason(rd_end_reason),
      .rd_end_stamp(rd_end_stamp),
      .rd_start(rd_start),
      .kinfo_wr_en(kinfo_wr_en),
      .kinfo_wr_tag(kinfo_wr_tag),
      .kinfo_wr_key(kinfo_wr_key),
      .lkp_rsp_valid(lkp_rsp_valid),
      .lkp_rsp_tag(lkp_rsp_tag),
      .lkp_rsp_hit(lkp_rsp_hit),
      .lkp_rsp_action(lkp_rsp_action),
      .csr_st_valid(csr_st_valid),
      .sta_st_ready(sta_st_ready),
      .csr_st_op(csr_st_op),
      .csr_st_index(csr_st_index),
      .csr_st_fresh(csr_st_fresh),
      .csr_st_rate_time(csr_st_rate_time),
      .op_valid_s5(op_valid_s5),
      .op_cmd_s5(op_cmd_s5),
      .op_code_s5(op_code_s5),
      .op_index_s5(op_index_s5),
      .op_gen_s5(op_gen_s5),
      .op_fresh_s5(op_fresh_s5),
      .op_time_s5(op_time_s5),
      .op_rate_s5(op_rate_s5),
      .op_start_s5(op_start_s5),
      .op_cost_s5(op_cost_s5),
      .op_limit_s5(op_limit_s5),
      .op_ceiling_s5(op_ceiling_s5),
      .op_restart_s5(op_restart_s5),
      .gen_ok_s7(gen_ok_s7),
      .rate_pass_s7(rate_pass_s7),
      .value_s7(value_s7),
      .sta_st_done(sta_st_done),
      .sta_st_rd_fresh(sta_st_rd_fresh),
      .sta_st_rd_rate_time(sta_st_rd_rate_time),
      .sta_st_rd_gen(sta_st_rd_gen),
      .sta_ref_valid(sta_ref_valid),
      .sta_ref_handle(sta_ref_handle),
      .sta_ref_count(sta_ref_count),
      .sta_out_valid(sta_out_valid),
      .sta_out_dest(sta_out_dest),
      .sta_out_entry(sta_out_entry),
      .sta_out_delayed(sta_out_delayed),
      .sta_out_delay_class(sta_out_delay_class),
      .sta_out_stamp(sta_out_stamp),
      .sta_ev_valid(sta_ev_valid),
      .sta_ev_accept(sta_ev_accept),
      .sta_ev_reason(sta_ev_reason),
      .sta_ev_source(sta_ev_source),
      .sta_ev_state_idx(sta_ev_state_idx)
  );

  cvy_sta_state u_state (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(sta_init_done),
      .op_valid_s5(op_valid_s5),
      .op_cmd_s5(op_cmd_s5),
      .op_code_s5(op_code_s5),
      .op_index_s5(op_index_s5),
      .op_gen_s5(op_gen_s5),
      .op_fresh_s5(op_fresh_s5),
      .op_time_s5(op_time_s5),
      .op_rate_s5(op_rate_s5),
      .op_start_s5(op_start_s5),
      .op_cost_s5(op_cost_s5),
      .op_limit_s5(op_limit_s5),
      .op_ceiling_s5(op_ceiling_s5),
      .op_restart_s5(op_restart_s5),
      .gen_ok_s7(gen_ok_s7),
      .rate_pass_s7(rate_pass_s7),
      .value_s7(value_s7)
  );

endmodule
