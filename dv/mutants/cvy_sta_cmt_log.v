module cvy_sta_cmt_log (
    clk,
    rst_n,
    init_done,
    cfg_rate_mode,
    cfg_rate_cost,
    cfg_rate_burst,
    head_ready,
    head_entry,
    head_end_idx,
    cmt_grant,
    rd_en,
    rd_entry,
    rd_end_idx,
    rd_handle_valid,
    rd_handle,
    rd_len,
    rd_pdu_reason,
    rd_end_reason,
    rd_end_stamp,
    rd_start,
    kinfo_wr_en,
    kinfo_wr_tag,
    kinfo_wr_key,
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
    csr_cnt_rd_valid,
    csr_cnt_rd_index,
    op_valid_s5,
    op_cmd_s5,
    op_code_s5,
    op_index_s5,
    op_gen_s5,
    op_fresh_s5,
    op_time_s5,
    op_rate_s5,
    op_start_s5,
    op_cost_s5,
    op_limit_s5,
    op_ceiling_s5,
    op_restart_s5,
    op_sec_s5,
    op_mac_pass_s5,
    op_cand_s5,
    op_cand_prev_s5,
    op_high_mask_s5,
    op_low_mask_s5,
    op_floor_s5,
    op_live_s6,
    gen_ok_s7,
    rate_pass_s7,
    stand_s7,
    fresh_ok_s7,
    value_s7,
    read_req,
    read_index,
    read_grant,
    read_done,
    read_fresh,
    mac_res_valid,
    mac_res_tag,
    mac_res_pass,
    mac_res_reason,
    mac_res_fresh,
    sent_valid,
    sent_tag,
    sent_fields,
    replay_valid,
    replay_chan,
    replay_entry,
    replay_end_idx,
    replay_ref,
    replay_fields,
    retire_valid,
    retire_chan,
    retire_entry,
    retire_accept,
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
    sta_ev_valid_seen,
    sta_ev_accept,
    sta_ev_reason,
    sta_ev_state_idx,
    count_valid_s8,
    count_accept_s8,
    count_read_s8,
    count_index_s8,
    addr,
    rd_hit,
    rd_data,
    pop,
    time_ns,
    ing_drop_valid,
    ing_drop_reason,
    ing_drop_source,
    egr_drop_valid,
    logged,
    overflow
);

  // elaborated widths; the proof stops on a port that no longer fits
  input wire clk;
  input wire rst_n;
  input wire init_done;
  input wire [31:0] cfg_rate_mode;
  input wire [511:0] cfg_rate_cost;
  input wire [511:0] cfg_rate_burst;
  input wire [4:0] head_ready;
  input wire [29:0] head_entry;
  input wire [29:0] head_end_idx;
  output wire [4:0] cmt_grant;
  output wire [4:0] rd_en;
  output wire [29:0] rd_entry;
  output wire [29:0] rd_end_idx;
  input wire [4:0] rd_handle_valid;
  input wire [59:0] rd_handle;
  input wire [54:0] rd_len;
  input wire [19:0] rd_pdu_reason;
  input wire [19:0] rd_end_reason;
  input wire [329:0] rd_end_stamp;
  input wire [319:0] rd_start;
  input wire kinfo_wr_en;
  input wire [8:0] kinfo_wr_tag;
  input wire [40:0] kinfo_wr_key;
  input wire lkp_rsp_valid;
  input wire [8:0] lkp_rsp_tag;
  input wire [1:0] lkp_rsp_hit;
  input wire [120:0] lkp_rsp_action;
  input wire csr_st_valid;
  output wire sta_st_ready;
  input wire [1:0] csr_st_op;
  input wire [12:0] csr_st_index;
  input wire [63:0] csr_st_fresh;
  input wire [63:0] csr_st_rate_time;
  input wire csr_cnt_rd_valid;
  input wire [12:0] csr_cnt_rd_index;
  output wire op_valid_s5;
  output wire op_cmd_s5;
  output wire [1:0] op_code_s5;
  output wire [12:0] op_index_s5;
  output wire [3:0] op_gen_s5;
  output wire [63:0] op_fresh_s5;
  output wire [63:0] op_time_s5;
  output wire op_rate_s5;
  output wire [63:0] op_start_s5;
  output wire [42:0] op_cost_s5;
  output wire [63:0] op_limit_s5;
  output wire [63:0] op_ceiling_s5;
  output wire [63:0] op_restart_s5;
  output wire op_sec_s5;
  output wire op_mac_pass_s5;
  output wire [63:0] op_cand_s5;
  output wire [63:0] op_cand_prev_s5;
  output wire [63:0] op_high_mask_s5;
  output wire [31:0] op_low_mask_s5;
  output wire [33:0] op_floor_s5;
  output wire op_live_s6;
  input wire gen_ok_s7;
  input wire rate_pass_s7;
  input wire stand_s7;
  input wire fresh_ok_s7;
  input wire [131:0] value_s7;
  input wire [4:0] read_req;
  input wire [64:0] read_index;
  output wire [4:0] read_grant;
  output wire [4:0] read_done;
  output wire [63:0] read_fresh;
  input wire mac_res_valid;
  input wire [8:0] mac_res_tag;
  input wire mac_res_pass;
  input wire [3:0] mac_res_reason;
  input wire [63:0] mac_res_fresh;
  input wire sent_valid;
  input wire [8:0] sent_tag;
  input wire [90:0] sent_fields;
  output wire replay_valid;
  output wire [2:0] replay_chan;
  output wire [5:0] replay_entry;
  output wire [5:0] replay_end_idx;
  output wire [63:0] replay_ref;
  output wire [90:0] replay_fields;
  output wire retire_valid;
  output wire [2:0] retire_chan;
  output wire [5:0] retire_entry;
  output wire retire_accept;
  output wire sta_st_done;
  output wire [63:0] sta_st_rd_fresh;
  output wire [63:0] sta_st_rd_rate_time;
  output wire [3:0] sta_st_rd_gen;
  output wire sta_ref_valid;
  output wire [11:0] sta_ref_handle;
  output wire [4:0] sta_ref_count;
  output wire sta_out_valid;
  output wire [19:0] sta_out_dest;
  output wire [77:0] sta_out_entry;
  output wire sta_out_delayed;
  output wire [2:0] sta_out_delay_class;
  output wire [65:0] sta_out_stamp;
  output reg sta_ev_valid_seen;
  output wire sta_ev_accept;
  output wire [3:0] sta_ev_reason;
  output wire [12:0] sta_ev_state_idx;
  output wire count_valid_s8;
  output wire count_accept_s8;
  output wire count_read_s8;
  output wire [12:0] count_index_s8;
  input wire [15:0] addr;
  output wire rd_hit;
  output wire [31:0] rd_data;
  input wire pop;
  input wire [63:0] time_ns;
  input wire ing_drop_valid;
  input wire [3:0] ing_drop_reason;
  input wire [4:0] ing_drop_source;
  input wire [19:0] egr_drop_valid;
  output wire logged;
  output wire overflow;

  // the commit event source is read by the drop log alone
  wire [4:0] sta_ev_source;
  wire sta_ev_valid;

  cvy_sta_cmt u_cmt (.*);

  cvy_csr_log u_log (.*);

  // Valid is compared through a flop. As a port it would cut the proof between
  // the commit stage and the drop log, which then sees it as a free input.
  always @(posedge clk) sta_ev_valid_seen <= sta_ev_valid;

endmodule
