module cvy_sta (
    clk,
    rst_n,
    sta_init_done,
    cfg_rate_mode,
    cfg_rate_cost,
    cfg_rate_burst,
    cfg_sec_mac_len,
    cfg_sec_fresh_len,
    cfg_sec_fresh_bits,
    cfg_sec_window,
    ing_key_valid,
    ing_key,
    ing_key_stamp,
    ing_key_frac,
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
    csr_cnt_snap,
    csr_cnt_rd_valid,
    csr_cnt_rd_index,
    sta_cnt_swap,
    sta_cnt_rd_done,
    sta_cnt_rd_accept,
    sta_cnt_rd_drop,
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
    sta_ev_state_idx,
    sta_mac_req_valid,
    sta_mac_req_chan,
    sta_mac_req_tag,
    sta_mac_req_replay,
    sta_mac_req_handle,
    sta_mac_req_len,
    sta_mac_req_mac_len,
    sta_mac_req_fresh_len,
    sta_mac_req_fresh_bits,
    sta_mac_req_window,
    sta_mac_req_key_idx,
    sta_mac_req_data_id,
    sta_mac_req_ref,
    sta_mac_req_chain,
    sta_mac_req_prev,
    mac_req_room,
    mac_res_valid,
    mac_res_chan,
    mac_res_tag,
    mac_res_replay,
    mac_res_pass,
    mac_res_reason,
    mac_res_fresh,
    mac_res_ref,
    mac_cand_valid,
    mac_cand_chan,
    mac_cand_tag,
    mac_cand_fresh,
    mac_cand_use,
    mac_cand_next
);

  `include "cvy_defs.vh"

  localparam START_W = RATE_TIME_W;
  localparam START_NS_W = RATE_TIME_W - FRAC_W;
  localparam PROD_W = LEN_W + RATE_COST_W;
  localparam FIELDS_W = CELL_IDX_W + LEN_W + MAC_LEN_W + FRESH_LEN_W + FRESH_BITS_W + WINDOW_W +
      KEY_IDX_W + DATA_ID_W;
  localparam PTR_W = ROQ_IDX_W + 1;
  localparam LOW_W = 32;
  localparam FLOOR_W = WINDOW_W + 2;
  localparam COUNT_W = 32;

  input wire clk;
  input wire rst_n;
  output wire sta_init_done;
  input wire [NUM_PROF*RATE_MODE_W-1:0] cfg_rate_mode;
  input wire [NUM_PROF*RATE_COST_W-1:0] cfg_rate_cost;
  input wire [NUM_PROF*RATE_BURST_W-1:0] cfg_rate_burst;
  input wire [NUM_PROF*MAC_LEN_W-1:0] cfg_sec_mac_len;
  input wire [NUM_PROF*FRESH_LEN_W-1:0] cfg_sec_fresh_len;
  input wire [NUM_PROF*FRESH_BITS_W-1:0] cfg_sec_fresh_bits;
  input wire [NUM_PROF*WINDOW_W-1:0] cfg_sec_window;
  input wire [NUM_CHAN-1:0] ing_key_valid;
  input wire [NUM_CHAN*KEY_W-1:0] ing_key;
  input wire [NUM_CHAN*STAMP_W-1:0] ing_key_stamp;
  input wire [NUM_CHAN*FRAC_W-1:0] ing_key_frac;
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
  input wire csr_cnt_snap;
  input wire csr_cnt_rd_valid;
  input wire [STATE_IDX_W-1:0] csr_cnt_rd_index;
  output wire sta_cnt_swap;
  output wire sta_cnt_rd_done;
  output wire [COUNT_W-1:0] sta_cnt_rd_accept;
  output wire [COUNT_W-1:0] sta_cnt_rd_drop;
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
  output wire sta_mac_req_valid;
  output wire [CHAN_W-1:0] sta_mac_req_chan;
  output wire [TAG_W-1:0] sta_mac_req_tag;
  output wire sta_mac_req_replay;
  output wire [CELL_IDX_W-1:0] sta_mac_req_handle;
  output wire [LEN_W-1:0] sta_mac_req_len;
  output wire [MAC_LEN_W-1:0] sta_mac_req_mac_len;
  output wire [FRESH_LEN_W-1:0] sta_mac_req_fresh_len;
  output wire [FRESH_BITS_W-1:0] sta_mac_req_fresh_bits;
  output wire [WINDOW_W-1:0] sta_mac_req_window;
  output wire [KEY_IDX_W-1:0] sta_mac_req_key_idx;
  output wire [DATA_ID_W-1:0] sta_mac_req_data_id;
  output wire [FRESH_W-1:0] sta_mac_req_ref;
  output wire sta_mac_req_chain;
  output wire [ROQ_IDX_W-1:0] sta_mac_req_prev;
  input wire [NUM_CHAN-1:0] mac_req_room;
  input wire mac_res_valid;
  input wire [CHAN_W-1:0] mac_res_chan;
  input wire [TAG_W-1:0] mac_res_tag;
  input wire mac_res_replay;
  input wire mac_res_pass;
  input wire [REASON_W-1:0] mac_res_reason;
  input wire [FRESH_W-1:0] mac_res_fresh;
  input wire [FRESH_W-1:0] mac_res_ref;
  input wire mac_cand_valid;
  input wire [CHAN_W-1:0] mac_cand_chan;
  input wire [TAG_W-1:0] mac_cand_tag;
  input wire [FRESH_W-1:0] mac_cand_fresh;
  input wire mac_cand_use;
  input wire [FRESH_W-1:0] mac_cand_next;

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
  wire [NUM_CHAN*ROQ_IDX_W-1:0] rd_entry;
  wire [NUM_CHAN*ROQ_IDX_W-1:0] rd_end_idx;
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
  wire op_sec_s5;
  wire op_mac_pass_s5;
  wire [FRESH_W-1:0] op_cand_s5;
  wire [FRESH_W-1:0] op_cand_prev_s5;
  wire [FRESH_W-1:0] op_high_mask_s5;
  wire [LOW_W-1:0] op_low_mask_s5;
  wire [FLOOR_W-1:0] op_floor_s5;
  wire op_live_s6;
  wire stand_s7;
  wire fresh_ok_s7;
  wire state_init_done;

  // route counters
  wire count_valid_s8;
  wire count_accept_s8;
  wire count_read_s8;
  wire [STATE_IDX_W-1:0] count_index_s8;
  wire count_init_done;

  // MAC requests, reference reads, replays and outcomes
  wire [NUM_CHAN-1:0] front_valid;
  wire [NUM_CHAN-1:0] front_take;
  wire [NUM_CHAN-1:0] front_replay;
  wire [NUM_CHAN*ROQ_IDX_W-1:0] front_entry;
  wire [NUM_CHAN*FIELDS_W-1:0] front_fields;
  wire [NUM_CHAN*FRESH_W-1:0] front_ref;
  wire [NUM_CHAN-1:0] front_chain;
  wire [NUM_CHAN*ROQ_IDX_W-1:0] front_prev;
  wire [NUM_CHAN-1:0] read_req;
  wire [NUM_CHAN*STATE_IDX_W-1:0] read_index;
  wire [NUM_CHAN-1:0] read_grant;
  wire [NUM_CHAN-1:0] read_done;
  wire [FRESH_W-1:0] read_fresh;
  wire [FIELDS_W-1:0] sent_fields;
  wire replay_valid;
  wire [CHAN_W-1:0] replay_chan;
  wire [ROQ_IDX_W-1:0] replay_entry;
  wire [ROQ_IDX_W-1:0] replay_end_idx;
  wire [FRESH_W-1:0] replay_ref;
  wire [FIELDS_W-1:0] replay_fields;
  wire retire_valid;
  wire [CHAN_W-1:0] retire_chan;
  wire [ROQ_IDX_W-1:0] retire_entry;
  wire res_secured;
  wire unused_mac_bits;

  // the rate check keeps 48 bits of ns, enough for its modulo 2^64 time
  wire [NUM_CHAN-1:0] unused_stamp_bits;

  // The result's reference and replay bit and the candidate's channel are
  // implied by the tag. A prediction takes the candidate's value for the
  // next PDU, which already accounts for its window.
  assign unused_mac_bits = ^{mac_res_replay, mac_res_ref, mac_cand_chan, mac_cand_fresh,
      mac_cand_use};

  assign res_secured = (lkp_rsp_hit != HIT_NONE) &&
      (lkp_rsp_action[ACT_SEC_PROF_LSB+:PROF_W] != {PROF_W{1'b0}});

  genvar chan;
  generate
    for (chan = 0; chan < NUM_CHAN; chan = chan + 1) begin : g_roq
      localparam [CHAN_W-1:0] CHAN_ID = chan;
      localparam DEPTH = (chan == CHAN_CAN) ? ROQ_CAN_DEPTH : ROQ_ETH_DEPTH;

      wire [PTR_W-1:0] walk_ptr;
      wire [PTR_W-1:0] head_ptr;
      wire [PTR_W-1:0] head_next;
      wire [DEPTH-1:0] waiting;
      wire cand_here;
      wire result_here;
      wire [START_W-1:0] key_start;

      assign res_valid[chan] = lkp_rsp_valid && (lkp_rsp_tag[TAG_W-1:ROQ_IDX_W] == CHAN_ID);
      assign unused_stamp_bits[chan] = ^ing_key_stamp[chan*STAMP_W+START_NS_W+:STAMP_W-START_NS_W];
      assign key_start = {
        ing_key_stamp[chan*STAMP_W+STAMP_NS_LSB+:START_NS_W], ing_key_frac[chan*FRAC_W+:FRAC_W]
      };
      assign cand_here = mac_cand_valid && (mac_cand_tag[TAG_W-1:ROQ_IDX_W] == CHAN_ID);
      assign result_here = mac_res_valid && (mac_res_chan == CHAN_ID);

      cvy_sta_pred #(
          .DEPTH(DEPTH)
      ) u_pred (
          .clk(clk),
          .rst_n(rst_n),
          .cfg_sec_mac_len(cfg_sec_mac_len),
          .cfg_sec_fresh_len(cfg_sec_fresh_len),
          .cfg_sec_fresh_bits(cfg_sec_fresh_bits),
          .cfg_sec_window(cfg_sec_window),
          .key_valid(ing_key_valid[chan]),
          .key_can(ing_key[chan*KEY_W+KEY_TYPE_LSB+:KEY_TYPE_W] == KEY_TYPE_CAN),
          .pdu_valid(ing_pdu_valid[chan]),
          .pdu_handle_valid(ing_pdu_handle_valid[chan]),
          .pdu_handle(ing_pdu_handle[chan*CELL_IDX_W+:CELL_IDX_W]),
          .pdu_len(ing_pdu_len[chan*LEN_W+:LEN_W]),
          .res_valid(res_valid[chan]),
          .res_secured(res_secured),
          .res_prof(lkp_rsp_action[ACT_SEC_PROF_LSB+:PROF_W]),
          .res_key_idx(lkp_rsp_action[ACT_KEY_IDX_LSB+:KEY_IDX_W]),
          .res_data_id(lkp_rsp_action[ACT_DATA_ID_LSB+:DATA_ID_W]),
          .res_state_idx(lkp_rsp_action[ACT_STATE_IDX_LSB+:STATE_IDX_W]),
          .cand_valid(cand_here),
          .cand_entry(mac_cand_tag[ROQ_IDX_W-1:0]),
          .cand_next(mac_cand_next),
          .result_valid(result_here),
          .result_entry(mac_res_tag[ROQ_IDX_W-1:0]),
          .result_fail(mac_res_reason == RSN_MAC),
          .replay_valid(replay_valid && (replay_chan == CHAN_ID)),
          .replay_entry(replay_entry),
          .retire_valid(retire_valid && (retire_chan == CHAN_ID)),
          .retire_entry(retire_entry),
          .head_ptr(head_ptr),
          .head_next(head_next),
          .walk_ptr(walk_ptr),
          .waiting(waiting),
          .read_req(read_req[chan]),
          .read_grant(read_grant[chan]),
          .read_index(read_index[chan*STATE_IDX_W+:STATE_IDX_W]),
          .read_done(read_done[chan]),
          .read_fresh(read_fresh),
          .req_valid(front_valid[chan]),
          .req_take(front_take[chan]),
          .req_replay(front_replay[chan]),
          .req_entry(front_entry[chan*ROQ_IDX_W+:ROQ_IDX_W]),
          .req_fields(front_fields[chan*FIELDS_W+:FIELDS_W]),
          .req_ref(front_ref[chan*FRESH_W+:FRESH_W]),
          .req_chain(front_chain[chan]),
          .req_prev(front_prev[chan*ROQ_IDX_W+:ROQ_IDX_W])
      );

      cvy_sta_roq #(
          .DEPTH(DEPTH)
      ) u_roq (
          .clk(clk),
          .rst_n(rst_n),
          .init_done(sta_init_done),
          .key_valid(ing_key_valid[chan]),
          .key(ing_key[chan*KEY_W+:KEY_W]),
          .key_start(key_start),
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
          .cmt_rd_entry(rd_entry[chan*ROQ_IDX_W+:ROQ_IDX_W]),
          .cmt_rd_end_idx(rd_end_idx[chan*ROQ_IDX_W+:ROQ_IDX_W]),
          .cmt_handle_valid(rd_handle_valid[chan]),
          .cmt_handle(rd_handle[chan*CELL_IDX_W+:CELL_IDX_W]),
          .cmt_len(rd_len[chan*LEN_W+:LEN_W]),
          .cmt_pdu_reason(rd_pdu_reason[chan*REASON_W+:REASON_W]),
          .cmt_end_reason(rd_end_reason[chan*REASON_W+:REASON_W]),
          .cmt_end_stamp(rd_end_stamp[chan*STAMP_W+:STAMP_W]),
          .cmt_start(rd_start[chan*START_W+:START_W]),
          .walk_ptr(walk_ptr),
          .waiting(waiting),
          .retire(retire_valid && (retire_chan == CHAN_ID)),
          .rewind(replay_valid && (replay_chan == CHAN_ID)),
          .rewind_entry(replay_entry),
          .rewind_end_idx(replay_end_idx),
          .head_ptr(head_ptr),
          .head_next(head_next)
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
      .csr_cnt_rd_valid(csr_cnt_rd_valid),
      .csr_cnt_rd_index(csr_cnt_rd_index),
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
      .op_sec_s5(op_sec_s5),
      .op_mac_pass_s5(op_mac_pass_s5),
      .op_cand_s5(op_cand_s5),
      .op_cand_prev_s5(op_cand_prev_s5),
      .op_high_mask_s5(op_high_mask_s5),
      .op_low_mask_s5(op_low_mask_s5),
      .op_floor_s5(op_floor_s5),
      .op_live_s6(op_live_s6),
      .gen_ok_s7(gen_ok_s7),
      .rate_pass_s7(rate_pass_s7),
      .stand_s7(stand_s7),
      .fresh_ok_s7(fresh_ok_s7),
      .value_s7(value_s7),
      .read_req(read_req),
      .read_index(read_index),
      .read_grant(read_grant),
      .read_done(read_done),
      .read_fresh(read_fresh),
      .mac_res_valid(mac_res_valid),
      .mac_res_tag(mac_res_tag),
      .mac_res_pass(mac_res_pass),
      .mac_res_reason(mac_res_reason),
      .mac_res_fresh(mac_res_fresh),
      .sent_valid(sta_mac_req_valid),
      .sent_tag(sta_mac_req_tag),
      .sent_fields(sent_fields),
      .replay_valid(replay_valid),
      .replay_chan(replay_chan),
      .replay_entry(replay_entry),
      .replay_end_idx(replay_end_idx),
      .replay_ref(replay_ref),
      .replay_fields(replay_fields),
      .retire_valid(retire_valid),
      .retire_chan(retire_chan),
      .retire_entry(retire_entry),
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
      .sta_ev_state_idx(sta_ev_state_idx),
      .count_valid_s8(count_valid_s8),
      .count_accept_s8(count_accept_s8),
      .count_read_s8(count_read_s8),
      .count_index_s8(count_index_s8)
  );

  // both sweeps take NUM_STATE cycles
  assign sta_init_done = state_init_done && count_init_done;

  cvy_sta_state u_state (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(state_init_done),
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
      .op_sec_s5(op_sec_s5),
      .op_mac_pass_s5(op_mac_pass_s5),
      .op_cand_s5(op_cand_s5),
      .op_cand_prev_s5(op_cand_prev_s5),
      .op_high_mask_s5(op_high_mask_s5),
      .op_low_mask_s5(op_low_mask_s5),
      .op_floor_s5(op_floor_s5),
      .op_live_s6(op_live_s6),
      .gen_ok_s7(gen_ok_s7),
      .rate_pass_s7(rate_pass_s7),
      .stand_s7(stand_s7),
      .fresh_ok_s7(fresh_ok_s7),
      .value_s7(value_s7)
  );

  cvy_sta_cnt u_cnt (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(count_init_done),
      .csr_cnt_snap(csr_cnt_snap),
      .count_valid_s8(count_valid_s8),
      .count_accept_s8(count_accept_s8),
      .count_read_s8(count_read_s8),
      .count_index_s8(count_index_s8),
      .sta_cnt_swap(sta_cnt_swap),
      .sta_cnt_rd_done(sta_cnt_rd_done),
      .sta_cnt_rd_accept(sta_cnt_rd_accept),
      .sta_cnt_rd_drop(sta_cnt_rd_drop)
  );

  cvy_sta_macreq u_macreq (
      .clk(clk),
      .rst_n(rst_n),
      .front_valid(front_valid),
      .front_take(front_take),
      .front_replay(front_replay),
      .front_entry(front_entry),
      .front_fields(front_fields),
      .front_ref(front_ref),
      .front_chain(front_chain),
      .front_prev(front_prev),
      .replay_valid(replay_valid),
      .replay_chan(replay_chan),
      .replay_entry(replay_entry),
      .replay_ref(replay_ref),
      .replay_fields(replay_fields),
      .mac_req_room(mac_req_room),
      .sta_mac_req_valid(sta_mac_req_valid),
      .sta_mac_req_chan(sta_mac_req_chan),
      .sta_mac_req_tag(sta_mac_req_tag),
      .sta_mac_req_replay(sta_mac_req_replay),
      .sta_mac_req_handle(sta_mac_req_handle),
      .sta_mac_req_len(sta_mac_req_len),
      .sta_mac_req_mac_len(sta_mac_req_mac_len),
      .sta_mac_req_fresh_len(sta_mac_req_fresh_len),
      .sta_mac_req_fresh_bits(sta_mac_req_fresh_bits),
      .sta_mac_req_window(sta_mac_req_window),
      .sta_mac_req_key_idx(sta_mac_req_key_idx),
      .sta_mac_req_data_id(sta_mac_req_data_id),
      .sta_mac_req_ref(sta_mac_req_ref),
      .sta_mac_req_chain(sta_mac_req_chain),
      .sta_mac_req_prev(sta_mac_req_prev),
      .sent_fields(sent_fields)
  );

endmodule
