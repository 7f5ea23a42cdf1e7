module cvy_sta_cmt (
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
    sta_ev_state_idx,
    count_valid_s8,
    count_accept_s8,
    count_read_s8,
    count_index_s8
);

  `include "cvy_defs.vh"

  // result and key copies addressed by lookup tag, channel 4 holds fewer entries
  localparam RES_DEPTH = (NUM_CHAN - 1) * ROQ_ETH_DEPTH + ROQ_CAN_DEPTH;
  localparam RES_W = HIT_W + ACT_W;
  localparam [NUM_PORT-1:0] CAN_PORTS = (1 << NUM_CAN) - 1;
  localparam GROUP_W = 5;
  localparam NUM_GROUP = NUM_PORT / GROUP_W;
  localparam GROUP_COUNT_W = 3;
  localparam START_W = RATE_TIME_W;
  localparam PROD_W = LEN_W + RATE_COST_W;
  localparam MRES_W = REASON_W + 1 + FRESH_W;
  localparam FIELDS_W = CELL_IDX_W + LEN_W + MAC_LEN_W + FRESH_LEN_W + FRESH_BITS_W + WINDOW_W +
      KEY_IDX_W + DATA_ID_W;
  localparam LOW_W = 32;
  localparam FLOOR_W = WINDOW_W + 2;
  localparam [FRESH_W-1:0] FRESH_ONE = 1;
  localparam [LOW_W-1:0] LOW_ONES = {LOW_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire init_done;
  input wire [NUM_PROF*RATE_MODE_W-1:0] cfg_rate_mode;
  input wire [NUM_PROF*RATE_COST_W-1:0] cfg_rate_cost;
  input wire [NUM_PROF*RATE_BURST_W-1:0] cfg_rate_burst;
  input wire [NUM_CHAN-1:0] head_ready;
  input wire [NUM_CHAN*ROQ_IDX_W-1:0] head_entry;
  input wire [NUM_CHAN*ROQ_IDX_W-1:0] head_end_idx;
  output wire [NUM_CHAN-1:0] cmt_grant;
  output wire [NUM_CHAN-1:0] rd_en;
  output wire [NUM_CHAN*ROQ_IDX_W-1:0] rd_entry;
  output wire [NUM_CHAN*ROQ_IDX_W-1:0] rd_end_idx;
  input wire [NUM_CHAN-1:0] rd_handle_valid;
  input wire [NUM_CHAN*CELL_IDX_W-1:0] rd_handle;
  input wire [NUM_CHAN*LEN_W-1:0] rd_len;
  input wire [NUM_CHAN*REASON_W-1:0] rd_pdu_reason;
  input wire [NUM_CHAN*REASON_W-1:0] rd_end_reason;
  input wire [NUM_CHAN*STAMP_W-1:0] rd_end_stamp;
  input wire [NUM_CHAN*START_W-1:0] rd_start;
  input wire kinfo_wr_en;
  input wire [TAG_W-1:0] kinfo_wr_tag;
  input wire [KEY_W-1:0] kinfo_wr_key;
  input wire lkp_rsp_valid;
  input wire [TAG_W-1:0] lkp_rsp_tag;
  input wire [HIT_W-1:0] lkp_rsp_hit;
  input wire [ACT_W-1:0] lkp_rsp_action;
  input wire csr_st_valid;
  output reg sta_st_ready;
  input wire [ST_OP_W-1:0] csr_st_op;
  input wire [STATE_IDX_W-1:0] csr_st_index;
  input wire [FRESH_W-1:0] csr_st_fresh;
  input wire [RATE_TIME_W-1:0] csr_st_rate_time;
  input wire csr_cnt_rd_valid;
  input wire [STATE_IDX_W-1:0] csr_cnt_rd_index;
  output wire op_valid_s5;
  output wire op_cmd_s5;
  output wire [ST_OP_W-1:0] op_code_s5;
  output wire [STATE_IDX_W-1:0] op_index_s5;
  output wire [GEN_W-1:0] op_gen_s5;
  output wire [FRESH_W-1:0] op_fresh_s5;
  output wire [RATE_TIME_W-1:0] op_time_s5;
  output wire op_rate_s5;
  output wire [START_W-1:0] op_start_s5;
  output wire [PROD_W-1:0] op_cost_s5;
  output wire [RATE_TIME_W-1:0] op_limit_s5;
  output wire [RATE_TIME_W-1:0] op_ceiling_s5;
  output wire [RATE_TIME_W-1:0] op_restart_s5;
  output wire op_sec_s5;
  output wire op_mac_pass_s5;
  output wire [FRESH_W-1:0] op_cand_s5;
  output wire [FRESH_W-1:0] op_cand_prev_s5;
  output wire [FRESH_W-1:0] op_high_mask_s5;
  output wire [LOW_W-1:0] op_low_mask_s5;
  output wire [FLOOR_W-1:0] op_floor_s5;
  output wire op_live_s6;
  input wire gen_ok_s7;
  input wire rate_pass_s7;
  input wire stand_s7;
  input wire fresh_ok_s7;
  input wire [STATE_W-1:0] value_s7;
  input wire [NUM_CHAN-1:0] read_req;
  input wire [NUM_CHAN*STATE_IDX_W-1:0] read_index;
  output wire [NUM_CHAN-1:0] read_grant;
  output wire [NUM_CHAN-1:0] read_done;
  output wire [FRESH_W-1:0] read_fresh;
  input wire mac_res_valid;
  input wire [TAG_W-1:0] mac_res_tag;
  input wire mac_res_pass;
  input wire [REASON_W-1:0] mac_res_reason;
  input wire [FRESH_W-1:0] mac_res_fresh;
  input wire sent_valid;
  input wire [TAG_W-1:0] sent_tag;
  input wire [FIELDS_W-1:0] sent_fields;
  output wire replay_valid;
  output wire [CHAN_W-1:0] replay_chan;
  output wire [ROQ_IDX_W-1:0] replay_entry;
  output wire [ROQ_IDX_W-1:0] replay_end_idx;
  output wire [FRESH_W-1:0] replay_ref;
  output wire [FIELDS_W-1:0] replay_fields;
  output wire retire_valid;
  output wire [CHAN_W-1:0] retire_chan;
  output wire [ROQ_IDX_W-1:0] retire_entry;
  output reg sta_st_done;
  output reg [FRESH_W-1:0] sta_st_rd_fresh;
  output reg [RATE_TIME_W-1:0] sta_st_rd_rate_time;
  output reg [GEN_W-1:0] sta_st_rd_gen;
  output reg sta_ref_valid;
  output reg [CELL_IDX_W-1:0] sta_ref_handle;
  output reg [PORT_W-1:0] sta_ref_count;
  output reg sta_out_valid;
  output reg [NUM_PORT-1:0] sta_out_dest;
  output reg [ENQ_W-1:0] sta_out_entry;
  output reg sta_out_delayed;
  output reg [DELAY_CLASS_W-1:0] sta_out_delay_class;
  output reg [STAMP_W-1:0] sta_out_stamp;
  output reg sta_ev_valid;
  output reg sta_ev_accept;
  output reg [REASON_W-1:0] sta_ev_reason;
  output reg [PORT_W-1:0] sta_ev_source;
  output reg [STATE_IDX_W-1:0] sta_ev_state_idx;
  output reg count_valid_s8;
  output reg count_accept_s8;
  output reg count_read_s8;
  output reg [STATE_IDX_W-1:0] count_index_s8;

  integer chan;
  integer port;
  integer group;

  // select
  wire st_take_s0;
  wire count_take_s0;
  wire read_take_s0;
  reg count_pending;
  reg [STATE_IDX_W-1:0] count_index;
  wire [NUM_CHAN-1:0] read_pick_s0;
  wire [NUM_CHAN-1:0] rr_grant_s0;
  reg [CHAN_W-1:0] chan_s0;
  reg [ROQ_IDX_W-1:0] entry_s0;
  reg [ROQ_IDX_W-1:0] end_idx_s0;
  reg [CHAN_W-1:0] read_chan_s0;
  reg [STATE_IDX_W-1:0] read_index_s0;

  // replay of the entry in s7 cancels the younger entries of its channel
  wire replay_s7;
  wire [CHAN_W-1:0] kill_chan;

  // ram read
  reg cmt_valid_s1;
  reg [CHAN_W-1:0] chan_s1;
  reg [ROQ_IDX_W-1:0] entry_s1;
  reg [ROQ_IDX_W-1:0] end_idx_s1;
  reg st_valid_s1;
  reg count_read_s1;
  reg read_valid_s1;
  reg [CHAN_W-1:0] read_chan_s1;
  reg [ST_OP_W-1:0] st_op_s1;
  reg [STATE_IDX_W-1:0] st_index_s1;
  reg [FRESH_W-1:0] st_fresh_s1;
  reg [RATE_TIME_W-1:0] st_time_s1;

  // decode and profile select
  reg cmt_valid_s2;
  reg [CHAN_W-1:0] chan_s2;
  reg st_valid_s2;
  reg count_read_s2;
  reg read_valid_s2;
  reg [CHAN_W-1:0] read_chan_s2;
  reg [ST_OP_W-1:0] st_op_s2;
  reg [STATE_IDX_W-1:0] st_index_s2;
  reg [FRESH_W-1:0] st_fresh_s2;
  reg [RATE_TIME_W-1:0] st_time_s2;
  wire [RES_W-1:0] res_s2;
  wire [KEY_W-1:0] key_s2;
  wire [HIT_W-1:0] hit_s2;
  wire [ACT_W-1:0] action_s2;
  reg handle_valid_s2;
  reg [CELL_IDX_W-1:0] handle_s2;
  reg [LEN_W-1:0] len_s2;
  reg [REASON_W-1:0] pdu_reason_s2;
  reg [REASON_W-1:0] end_reason_s2;
  reg [STAMP_W-1:0] end_stamp_s2;
  reg [START_W-1:0] start_s2;
  wire [KEY_TYPE_W-1:0] key_type_s2;
  wire is_pdu_s2;
  wire is_frame_s2;
  wire id_rewrite_s2;
  reg [ENQ_W-1:0] enq_s2;
  reg [ROQ_IDX_W-1:0] entry_s2;
  reg [ROQ_IDX_W-1:0] end_idx_s2;
  wire [MRES_W-1:0] mres_s2;
  wire [FIELDS_W-1:0] fields_s2;
  wire secured_s2;
  wire requested_s2;

  // rate product
  reg cmt_valid_s3;
  reg [CHAN_W-1:0] chan_s3;
  reg [ROQ_IDX_W-1:0] entry_s3;
  reg [ROQ_IDX_W-1:0] end_idx_s3;
  reg count_read_s3;
  reg read_valid_s3;
  reg [CHAN_W-1:0] read_chan_s3;
  reg requested_s3;
  reg [REASON_W-1:0] mac_reason_s3;
  reg mac_pass_s3;
  reg [FRESH_W-1:0] cand_s3;
  reg [FRESH_BITS_W-1:0] fresh_bits_s3;
  reg [WINDOW_W-1:0] window_s3;
  reg [FIELDS_W-1:0] fields_s3;
  wire [FRESH_W-1:0] step_s3;
  wire [LOW_W-1:0] low_mask_s3;
  reg hit_s3;
  reg [REASON_W-1:0] ingress_reason_s3;
  reg [NUM_PORT-1:0] dest_s3;
  reg secured_s3;
  reg [STATE_IDX_W-1:0] state_idx_s3;
  reg [GEN_W-1:0] gen_s3;
  reg [PORT_W-1:0] source_s3;
  reg handle_valid_s3;
  reg [CELL_IDX_W-1:0] handle_s3;
  reg [ENQ_W-1:0] enq_s3;
  reg delayed_s3;
  reg [DELAY_CLASS_W-1:0] delay_class_s3;
  reg [STAMP_W-1:0] stamp_s3;
  reg st_valid_s3;
  reg [ST_OP_W-1:0] st_op_s3;
  reg [STATE_IDX_W-1:0] st_index_s3;
  reg [FRESH_W-1:0] st_fresh_s3;
  reg [RATE_TIME_W-1:0] st_time_s3;
  reg [NUM_GROUP*GROUP_COUNT_W-1:0] group_count_s3;
  reg [REASON_W-1:0] early_reason_s3;

  // rate chunk sums
  reg cmt_valid_s4;
  reg [CHAN_W-1:0] chan_s4;
  reg [ROQ_IDX_W-1:0] entry_s4;
  reg [ROQ_IDX_W-1:0] end_idx_s4;
  reg count_read_s4;
  reg read_valid_s4;
  reg [CHAN_W-1:0] read_chan_s4;
  reg requested_s4;
  reg [REASON_W-1:0] mac_reason_s4;
  reg mac_pass_s4;
  reg [FRESH_W-1:0] cand_s4;
  reg [LOW_W-1:0] low_mask_s4;
  reg [FIELDS_W-1:0] fields_s4;
  reg hit_s4;
  reg [REASON_W-1:0] early_reason_s4;
  reg dest_empty_s4;
  reg secured_s4;
  reg [STATE_IDX_W-1:0] state_idx_s4;
  reg [GEN_W-1:0] gen_s4;
  reg [PORT_W-1:0] source_s4;
  reg handle_valid_s4;
  reg [CELL_IDX_W-1:0] handle_s4;
  reg [NUM_GROUP*GROUP_COUNT_W-1:0] group_count_s4;
  reg [PORT_W-1:0] dest_count_s4;
  reg [NUM_PORT-1:0] dest_s4;
  reg [ENQ_W-1:0] enq_s4;
  reg delayed_s4;
  reg [DELAY_CLASS_W-1:0] delay_class_s4;
  reg [STAMP_W-1:0] stamp_s4;
  reg st_valid_s4;
  reg [ST_OP_W-1:0] st_op_s4;
  reg [STATE_IDX_W-1:0] st_index_s4;
  reg [FRESH_W-1:0] st_fresh_s4;
  reg [RATE_TIME_W-1:0] st_time_s4;

  // carry select and state read
  reg cmt_valid_s5;
  reg [CHAN_W-1:0] chan_s5;
  reg [ROQ_IDX_W-1:0] entry_s5;
  reg [ROQ_IDX_W-1:0] end_idx_s5;
  reg count_read_s5;
  reg read_valid_s5;
  reg [CHAN_W-1:0] read_chan_s5;
  reg requested_s5;
  reg [REASON_W-1:0] mac_reason_s5;
  reg mac_pass_s5;
  reg [FRESH_W-1:0] cand_s5;
  reg [LOW_W-1:0] low_mask_s5;
  reg [FIELDS_W-1:0] fields_s5;
  wire [FRESH_W-1:0] floor_s5;
  wire mac_reason_ok_s5;
  wire sec_clean_s5;
  wire unused_floor_bits;
  reg hit_s5;
  reg [REASON_W-1:0] early_reason_s5;
  reg dest_empty_s5;
  reg secured_s5;
  reg [STATE_IDX_W-1:0] state_idx_s5;
  reg [GEN_W-1:0] gen_s5;
  reg [PORT_W-1:0] source_s5;
  reg handle_valid_s5;
  reg [CELL_IDX_W-1:0] handle_s5;
  reg [PORT_W-1:0] dest_count_s5;
  reg [NUM_PORT-1:0] dest_s5;
  reg [ENQ_W-1:0] enq_s5;
  reg delayed_s5;
  reg [DELAY_CLASS_W-1:0] delay_class_s5;
  reg [STAMP_W-1:0] stamp_s5;
  reg st_valid_s5;
  reg [ST_OP_W-1:0] st_op_s5;
  reg [STATE_IDX_W-1:0] st_index_s5;
  reg [FRESH_W-1:0] st_fresh_s5;
  reg [RATE_TIME_W-1:0] st_time_s5;
  wire rate_on_s5;
  wire over_s5;
  wire clean_s5;

  // state modify
  reg cmt_valid_s6;
  reg [CHAN_W-1:0] chan_s6;
  reg [ROQ_IDX_W-1:0] entry_s6;
  reg [ROQ_IDX_W-1:0] end_idx_s6;
  reg count_read_s6;
  reg hit_s6;
  reg [STATE_IDX_W-1:0] count_index_s6;
  reg read_valid_s6;
  reg [CHAN_W-1:0] read_chan_s6;
  reg requested_s6;
  reg [REASON_W-1:0] mac_reason_s6;
  reg mac_pass_s6;
  reg [FIELDS_W-1:0] fields_s6;
  reg [REASON_W-1:0] early_reason_s6;
  reg dest_empty_s6;
  reg secured_s6;
  reg rate_on_s6;
  reg over_s6;
  reg [STATE_IDX_W-1:0] state_idx_s6;
  reg [PORT_W-1:0] source_s6;
  reg handle_valid_s6;
  reg [CELL_IDX_W-1:0] handle_s6;
  reg [PORT_W-1:0] dest_count_s6;
  reg [NUM_PORT-1:0] dest_s6;
  reg [ENQ_W-1:0] enq_s6;
  reg delayed_s6;
  reg [DELAY_CLASS_W-1:0] delay_class_s6;
  reg [STAMP_W-1:0] stamp_s6;
  reg st_valid_s6;

  // state write and outcome
  reg cmt_valid_s7;
  reg [CHAN_W-1:0] chan_s7;
  reg [ROQ_IDX_W-1:0] entry_s7;
  reg [ROQ_IDX_W-1:0] end_idx_s7;
  reg count_read_s7;
  reg hit_s7;
  reg [STATE_IDX_W-1:0] count_index_s7;
  reg read_valid_s7;
  reg [CHAN_W-1:0] read_chan_s7;
  reg requested_s7;
  reg [REASON_W-1:0] mac_reason_s7;
  reg mac_pass_s7;
  reg [FIELDS_W-1:0] fields_s7;
  wire mac_reason_ok_s7;
  reg [REASON_W-1:0] early_reason_s7;
  reg dest_empty_s7;
  reg secured_s7;
  reg rate_on_s7;
  reg over_s7;
  reg [STATE_IDX_W-1:0] state_idx_s7;
  reg [PORT_W-1:0] source_s7;
  reg handle_valid_s7;
  reg [CELL_IDX_W-1:0] handle_s7;
  reg [PORT_W-1:0] dest_count_s7;
  reg [NUM_PORT-1:0] dest_s7;
  reg [ENQ_W-1:0] enq_s7;
  reg delayed_s7;
  reg [DELAY_CLASS_W-1:0] delay_class_s7;
  reg [STAMP_W-1:0] stamp_s7;
  reg st_valid_s7;
  reg [REASON_W-1:0] reason_s7;
  wire accept_s7;

  // commit select: a state command takes the slot of one commit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sta_st_ready <= 1'b0;
    end else begin
      sta_st_ready <= init_done;
    end
  end

  // A route counter read and then a reference read for the MAC requests
  // take a slot the same way, after a state command.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_pending <= 1'b0;
    end else if (csr_cnt_rd_valid) begin
      count_pending <= 1'b1;
    end else if (count_take_s0) begin
      count_pending <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (csr_cnt_rd_valid) begin
      count_index <= csr_cnt_rd_index;
    end
  end

  assign st_take_s0 = csr_st_valid && sta_st_ready;
  assign count_take_s0 = count_pending && sta_st_ready && !st_take_s0;
  assign read_take_s0 = (|read_req) && sta_st_ready && !st_take_s0 && !count_take_s0;

  cvy_sta_rr #(
      .N(NUM_CHAN)
  ) u_rr (
      .clk(clk),
      .rst_n(rst_n),
      .req(head_ready),
      .advance(!st_take_s0 && !count_take_s0 && !read_take_s0),
      .grant(rr_grant_s0)
  );

  cvy_sta_rr #(
      .N(NUM_CHAN)
  ) u_read_rr (
      .clk(clk),
      .rst_n(rst_n),
      .req(read_req),
      .advance(read_take_s0),
      .grant(read_pick_s0)
  );

  assign cmt_grant = (st_take_s0 || count_take_s0 || read_take_s0) ? {NUM_CHAN{1'b0}} : rr_grant_s0;
  assign read_grant = read_take_s0 ? read_pick_s0 : {NUM_CHAN{1'b0}};

  always @(*) begin
    read_chan_s0  = {CHAN_W{1'b0}};
    read_index_s0 = {STATE_IDX_W{1'b0}};
    for (chan = 0; chan < NUM_CHAN; chan = chan + 1) begin
      if (read_pick_s0[chan]) begin
        read_chan_s0  = chan[CHAN_W-1:0];
        read_index_s0 = read_index[chan*STATE_IDX_W+:STATE_IDX_W];
      end
    end
  end

  always @(*) begin
    chan_s0 = {CHAN_W{1'b0}};
    entry_s0 = {ROQ_IDX_W{1'b0}};
    end_idx_s0 = {ROQ_IDX_W{1'b0}};
    for (chan = 0; chan < NUM_CHAN; chan = chan + 1) begin
      if (rr_grant_s0[chan]) begin
        chan_s0 = chan[CHAN_W-1:0];
        entry_s0 = head_entry[chan*ROQ_IDX_W+:ROQ_IDX_W];
        end_idx_s0 = head_end_idx[chan*ROQ_IDX_W+:ROQ_IDX_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmt_valid_s1  <= 1'b0;
      st_valid_s1   <= 1'b0;
      count_read_s1 <= 1'b0;
      read_valid_s1 <= 1'b0;
    end else begin
      cmt_valid_s1  <= (|cmt_grant) && !(replay_s7 && (chan_s0 == kill_chan));
      st_valid_s1   <= st_take_s0;
      count_read_s1 <= count_take_s0;
      read_valid_s1 <= read_take_s0;
    end
  end

  always @(posedge clk) begin
    chan_s1 <= chan_s0;
    entry_s1 <= entry_s0;
    end_idx_s1 <= end_idx_s0;
    read_chan_s1 <= read_chan_s0;
    st_op_s1 <= st_take_s0 ? csr_st_op : ST_OP_READ;
    st_index_s1 <= st_take_s0 ? csr_st_index : (count_take_s0 ? count_index : read_index_s0);
    st_fresh_s1 <= csr_st_fresh;
    st_time_s1 <= csr_st_rate_time;
  end

  // Each queue reads at its own copy of the entry and end index, loaded
  // only when that queue is granted. A shared register would drive the read
  // muxes of all five queues, too wide a fanout for the clock.
  genvar read_chan;
  generate
    for (read_chan = 0; read_chan < NUM_CHAN; read_chan = read_chan + 1) begin : g_rd
      localparam [CHAN_W-1:0] CHAN_ID = read_chan;

      reg [ROQ_IDX_W-1:0] queue_entry_s1;
      reg [ROQ_IDX_W-1:0] queue_end_idx_s1;

      always @(posedge clk) begin
        if (rr_grant_s0[read_chan]) begin
          queue_entry_s1   <= head_entry[read_chan*ROQ_IDX_W+:ROQ_IDX_W];
          queue_end_idx_s1 <= head_end_idx[read_chan*ROQ_IDX_W+:ROQ_IDX_W];
        end
      end

      assign rd_en[read_chan] = cmt_valid_s1 && (chan_s1 == CHAN_ID);
      assign rd_entry[read_chan*ROQ_IDX_W+:ROQ_IDX_W] = queue_entry_s1;
      assign rd_end_idx[read_chan*ROQ_IDX_W+:ROQ_IDX_W] = queue_end_idx_s1;
    end
  endgenerate

  cvy_ram_tp #(
      .DEPTH(RES_DEPTH),
      .WIDTH(RES_W)
  ) u_res_ram (
      .clk(clk),
      .rd_en(cmt_valid_s1),
      .rd_addr({chan_s1, entry_s1}),
      .rd_data(res_s2),
      .wr_en(lkp_rsp_valid),
      .wr_addr(lkp_rsp_tag),
      .wr_data({lkp_rsp_hit, lkp_rsp_action})
  );

  cvy_ram_tp #(
      .DEPTH(RES_DEPTH),
      .WIDTH(KEY_W)
  ) u_key_ram (
      .clk(clk),
      .rd_en(cmt_valid_s1),
      .rd_addr({chan_s1, entry_s1}),
      .rd_data(key_s2),
      .wr_en(kinfo_wr_en),
      .wr_addr(kinfo_wr_tag),
      .wr_data(kinfo_wr_key)
  );

  // MAC results by tag, and the request each one answers
  cvy_ram_tp #(
      .DEPTH(RES_DEPTH),
      .WIDTH(MRES_W)
  ) u_mres_ram (
      .clk(clk),
      .rd_en(cmt_valid_s1),
      .rd_addr({chan_s1, entry_s1}),
      .rd_data(mres_s2),
      .wr_en(mac_res_valid),
      .wr_addr(mac_res_tag),
      .wr_data({mac_res_reason, mac_res_pass, mac_res_fresh})
  );

  cvy_ram_tp #(
      .DEPTH(RES_DEPTH),
      .WIDTH(FIELDS_W)
  ) u_sent_ram (
      .clk(clk),
      .rd_en(cmt_valid_s1),
      .rd_addr({chan_s1, entry_s1}),
      .rd_data(fields_s2),
      .wr_en(sent_valid),
      .wr_addr(sent_tag),
      .wr_data(sent_fields)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmt_valid_s2  <= 1'b0;
      st_valid_s2   <= 1'b0;
      count_read_s2 <= 1'b0;
      read_valid_s2 <= 1'b0;
    end else begin
      cmt_valid_s2  <= cmt_valid_s1 && !(replay_s7 && (chan_s1 == kill_chan));
      st_valid_s2   <= st_valid_s1;
      count_read_s2 <= count_read_s1;
      read_valid_s2 <= read_valid_s1;
    end
  end

  always @(posedge clk) begin
    chan_s2 <= chan_s1;
    entry_s2 <= entry_s1;
    end_idx_s2 <= end_idx_s1;
    read_chan_s2 <= read_chan_s1;
    st_op_s2 <= st_op_s1;
    st_index_s2 <= st_index_s1;
    st_fresh_s2 <= st_fresh_s1;
    st_time_s2 <= st_time_s1;
  end

  // decode
  always @(*) begin
    handle_valid_s2 = 1'b0;
    handle_s2 = {CELL_IDX_W{1'b0}};
    len_s2 = {LEN_W{1'b0}};
    pdu_reason_s2 = RSN_NONE;
    end_reason_s2 = RSN_NONE;
    end_stamp_s2 = {STAMP_W{1'b0}};
    start_s2 = {START_W{1'b0}};
    for (chan = 0; chan < NUM_CHAN; chan = chan + 1) begin
      if (chan_s2 == chan[CHAN_W-1:0]) begin
        handle_valid_s2 = rd_handle_valid[chan];
        handle_s2 = rd_handle[chan*CELL_IDX_W+:CELL_IDX_W];
        len_s2 = rd_len[chan*LEN_W+:LEN_W];
        pdu_reason_s2 = rd_pdu_reason[chan*REASON_W+:REASON_W];
        end_reason_s2 = rd_end_reason[chan*REASON_W+:REASON_W];
        end_stamp_s2 = rd_end_stamp[chan*STAMP_W+:STAMP_W];
        start_s2 = rd_start[chan*START_W+:START_W];
      end
    end
  end

  assign {hit_s2, action_s2} = res_s2;
  assign key_type_s2 = key_s2[KEY_TYPE_LSB+:KEY_TYPE_W];
  assign is_pdu_s2 = (key_type_s2 == KEY_TYPE_CAN);
  assign is_frame_s2 = (key_type_s2 == KEY_TYPE_ETH) || (key_type_s2 == KEY_TYPE_UDP);
  assign id_rewrite_s2 = action_s2[ACT_CAN_ID_EN_BIT];

  // a secured PDU was sent to the MAC unit when it hit and its data was stored
  assign secured_s2 = is_pdu_s2 && (action_s2[ACT_SEC_PROF_LSB+:PROF_W] != {PROF_W{1'b0}});
  assign requested_s2 = secured_s2 && (hit_s2 != HIT_NONE) && handle_valid_s2;

  always @(*) begin
    enq_s2 = {ENQ_W{1'b0}};
    enq_s2[ENQ_HANDLE_LSB+:CELL_IDX_W] = handle_s2;
    enq_s2[ENQ_KIND_BIT] = is_pdu_s2 ? KIND_PDU : KIND_ETH;
    enq_s2[ENQ_LEN_LSB+:LEN_W] = len_s2;
    enq_s2[ENQ_IDE_BIT] = id_rewrite_s2 ? action_s2[ACT_CAN_IDE_BIT] : key_s2[KEY_CAN_IDE_BIT];
    enq_s2[ENQ_ID_LSB+:CAN_ID_W] = id_rewrite_s2 ? action_s2[ACT_CAN_ID_LSB+:CAN_ID_W] :
        key_s2[KEY_CAN_ID_LSB+:CAN_ID_W];
    enq_s2[ENQ_VLAN_OP_LSB+:VLAN_OP_W] = action_s2[ACT_VLAN_OP_LSB+:VLAN_OP_W];
    enq_s2[ENQ_VID_LSB+:VID_W] = action_s2[ACT_VID_LSB+:VID_W];
    enq_s2[ENQ_PCP_LSB+:PCP_W] = action_s2[ACT_PCP_LSB+:PCP_W];
    enq_s2[ENQ_CLASS_LSB+:ETH_CLASS_W] = action_s2[ACT_ETH_CLASS_LSB+:ETH_CLASS_W];
    enq_s2[ENQ_SRC_LSB+:PORT_W] = key_s2[KEY_SRC_LSB+:PORT_W];
  end

  // rate profile sampled here, the first cycle its index is known
  cvy_sta_rate u_rate (
      .clk(clk),
      .cfg_rate_mode(cfg_rate_mode),
      .cfg_rate_cost(cfg_rate_cost),
      .cfg_rate_burst(cfg_rate_burst),
      .prof_s2(action_s2[ACT_RATE_PROF_LSB+:PROF_W]),
      .len_s2(len_s2),
      .start_s2(start_s2),
      .rate_on_s5(rate_on_s5),
      .over_s5(over_s5),
      .start_s5(op_start_s5),
      .cost_s5(op_cost_s5),
      .limit_s5(op_limit_s5),
      .ceiling_s5(op_ceiling_s5),
      .restart_s5(op_restart_s5)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmt_valid_s3  <= 1'b0;
      st_valid_s3   <= 1'b0;
      count_read_s3 <= 1'b0;
      read_valid_s3 <= 1'b0;
    end else begin
      cmt_valid_s3  <= cmt_valid_s2 && !(replay_s7 && (chan_s2 == kill_chan));
      st_valid_s3   <= st_valid_s2;
      count_read_s3 <= count_read_s2;
      read_valid_s3 <= read_valid_s2;
    end
  end

  always @(posedge clk) begin
    chan_s3 <= chan_s2;
    entry_s3 <= entry_s2;
    end_idx_s3 <= end_idx_s2;
    read_chan_s3 <= read_chan_s2;
    requested_s3 <= requested_s2;
    {mac_reason_s3, mac_pass_s3, cand_s3} <= mres_s2;
    fresh_bits_s3 <= fields_s2[KEY_IDX_W+DATA_ID_W+WINDOW_W+:FRESH_BITS_W];
    window_s3 <= fields_s2[KEY_IDX_W+DATA_ID_W+:WINDOW_W];
    fields_s3 <= fields_s2;
  end

  // Operands of the commit check, ready before the state read: V - 2^F,
  // V - window and the masks of the received bits.
  assign step_s3 = FRESH_ONE << fresh_bits_s3;
  assign low_mask_s3 = ~(LOW_ONES << fresh_bits_s3);

  cvy_sta_sum #(
      .CARRY_IN(1)
  ) u_cand_prev (
      .clk(clk),
      .a_s3(cand_s3),
      .b_s3(~step_s3),
      .sum_s5(op_cand_prev_s5)
  );

  cvy_sta_sum #(
      .CARRY_IN(1)
  ) u_floor (
      .clk(clk),
      .a_s3(cand_s3),
      .b_s3(~{{(FRESH_W - WINDOW_W) {1'b0}}, window_s3}),
      .sum_s5(floor_s5)
  );

  // an ethernet frame never goes to a CAN bus
  always @(posedge clk) begin
    hit_s3 <= (hit_s2 != HIT_NONE);
    ingress_reason_s3 <= (pdu_reason_s2 != RSN_NONE) ? pdu_reason_s2 : end_reason_s2;
    dest_s3 <= action_s2[ACT_DEST_LSB+:NUM_PORT] & (is_frame_s2 ? ~CAN_PORTS : {NUM_PORT{1'b1}});
    secured_s3 <= secured_s2;
    state_idx_s3 <= action_s2[ACT_STATE_IDX_LSB+:STATE_IDX_W];
    gen_s3 <= action_s2[ACT_GEN_LSB+:GEN_W];
    source_s3 <= key_s2[KEY_SRC_LSB+:PORT_W];
    handle_valid_s3 <= handle_valid_s2;
    handle_s3 <= handle_s2;
    enq_s3 <= enq_s2;
    delayed_s3 <= action_s2[ACT_DELAYED_BIT];
    delay_class_s3 <= action_s2[ACT_DELAY_CLASS_LSB+:DELAY_CLASS_W];
    stamp_s3 <= end_stamp_s2;
    st_op_s3 <= st_op_s2;
    st_index_s3 <= st_index_s2;
    st_fresh_s3 <= st_fresh_s2;
    st_time_s3 <= st_time_s2;
  end

  // destination count, in groups of five ports and then summed
  always @(*) begin
    group_count_s3 = {(NUM_GROUP * GROUP_COUNT_W) {1'b0}};
    for (port = 0; port < NUM_PORT; port = port + 1) begin
      group_count_s3[(port/GROUP_W)*GROUP_COUNT_W+:GROUP_COUNT_W] =
          group_count_s3[(port/GROUP_W)*GROUP_COUNT_W+:GROUP_COUNT_W] +
          {{(GROUP_COUNT_W - 1) {1'b0}}, dest_s3[port]};
    end
  end

  always @(*) begin
    dest_count_s4 = {PORT_W{1'b0}};
    for (group = 0; group < NUM_GROUP; group = group + 1) begin
      dest_count_s4 = dest_count_s4 +
          {{(PORT_W - GROUP_COUNT_W) {1'b0}}, group_count_s4[group*GROUP_COUNT_W+:GROUP_COUNT_W]};
    end
  end

  always @(*) begin
    if (ingress_reason_s3 != RSN_NONE) begin
      early_reason_s3 = ingress_reason_s3;
    end else if (!hit_s3) begin
      early_reason_s3 = RSN_NO_ROUTE;
    end else begin
      early_reason_s3 = RSN_NONE;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmt_valid_s4  <= 1'b0;
      st_valid_s4   <= 1'b0;
      count_read_s4 <= 1'b0;
      read_valid_s4 <= 1'b0;
    end else begin
      cmt_valid_s4  <= cmt_valid_s3 && !(replay_s7 && (chan_s3 == kill_chan));
      st_valid_s4   <= st_valid_s3;
      count_read_s4 <= count_read_s3;
      read_valid_s4 <= read_valid_s3;
    end
  end

  always @(posedge clk) begin
    chan_s4 <= chan_s3;
    entry_s4 <= entry_s3;
    end_idx_s4 <= end_idx_s3;
    read_chan_s4 <= read_chan_s3;
    requested_s4 <= requested_s3;
    mac_reason_s4 <= mac_reason_s3;
    mac_pass_s4 <= mac_pass_s3;
    cand_s4 <= cand_s3;
    low_mask_s4 <= low_mask_s3;
    fields_s4 <= fields_s3;
  end

  always @(posedge clk) begin
    hit_s4 <= hit_s3;
    early_reason_s4 <= early_reason_s3;
    dest_empty_s4 <= (dest_s3 == {NUM_PORT{1'b0}});
    secured_s4 <= secured_s3;
    state_idx_s4 <= hit_s3 ? state_idx_s3 : {STATE_IDX_W{1'b0}};
    gen_s4 <= gen_s3;
    source_s4 <= source_s3;
    handle_valid_s4 <= handle_valid_s3;
    handle_s4 <= handle_s3;
    group_count_s4 <= group_count_s3;
    dest_s4 <= dest_s3;
    enq_s4 <= enq_s3;
    delayed_s4 <= delayed_s3;
    delay_class_s4 <= delay_class_s3;
    stamp_s4 <= stamp_s3;
    st_op_s4 <= st_op_s3;
    st_index_s4 <= st_index_s3;
    st_fresh_s4 <= st_fresh_s3;
    st_time_s4 <= st_time_s3;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmt_valid_s5  <= 1'b0;
      st_valid_s5   <= 1'b0;
      count_read_s5 <= 1'b0;
      read_valid_s5 <= 1'b0;
    end else begin
      cmt_valid_s5  <= cmt_valid_s4 && !(replay_s7 && (chan_s4 == kill_chan));
      st_valid_s5   <= st_valid_s4;
      count_read_s5 <= count_read_s4;
      read_valid_s5 <= read_valid_s4;
    end
  end

  always @(posedge clk) begin
    chan_s5 <= chan_s4;
    entry_s5 <= entry_s4;
    end_idx_s5 <= end_idx_s4;
    read_chan_s5 <= read_chan_s4;
    requested_s5 <= requested_s4;
    mac_reason_s5 <= mac_reason_s4;
    mac_pass_s5 <= mac_pass_s4;
    cand_s5 <= cand_s4;
    low_mask_s5 <= low_mask_s4;
    fields_s5 <= fields_s4;
  end

  always @(posedge clk) begin
    hit_s5 <= hit_s4;
    early_reason_s5 <= early_reason_s4;
    dest_empty_s5 <= dest_empty_s4;
    secured_s5 <= secured_s4;
    state_idx_s5 <= state_idx_s4;
    gen_s5 <= gen_s4;
    source_s5 <= source_s4;
    handle_valid_s5 <= handle_valid_s4;
    handle_s5 <= handle_s4;
    dest_count_s5 <= dest_count_s4;
    dest_s5 <= dest_s4;
    enq_s5 <= enq_s4;
    delayed_s5 <= delayed_s4;
    delay_class_s5 <= delay_class_s4;
    stamp_s5 <= stamp_s4;
    st_op_s5 <= st_op_s4;
    st_index_s5 <= st_index_s4;
    st_fresh_s5 <= st_fresh_s4;
    st_time_s5 <= st_time_s4;
  end

  // State operation: the checks of a hit, a state command or a reference
  // read. A secured PDU whose MAC unit found it too short or its key
  // missing goes no further than the generation check.
  assign mac_reason_ok_s5 = (mac_reason_s5 != RSN_SHORT_SECURED) &&
      (mac_reason_s5 != RSN_INVALID_KEY);
  assign sec_clean_s5 = !secured_s5 || (requested_s5 && mac_reason_ok_s5);
  assign clean_s5 = (early_reason_s5 == RSN_NONE) && !dest_empty_s5 && sec_clean_s5;

  assign op_valid_s5 = (cmt_valid_s5 && hit_s5) || st_valid_s5 || count_read_s5 || read_valid_s5;
  assign op_cmd_s5 = st_valid_s5 || count_read_s5 || read_valid_s5;
  assign op_code_s5 = st_op_s5;
  assign op_index_s5 = op_cmd_s5 ? st_index_s5 : state_idx_s5;
  assign op_gen_s5 = gen_s5;
  assign op_fresh_s5 = st_fresh_s5;
  assign op_time_s5 = st_time_s5;
  assign op_rate_s5 = clean_s5 && rate_on_s5 && !over_s5;

  // freshness write of a secured PDU, unless its rate check has already failed
  assign op_sec_s5 = clean_s5 && secured_s5 && !(rate_on_s5 && over_s5);
  assign op_mac_pass_s5 = mac_pass_s5;
  assign op_cand_s5 = cand_s5;
  assign op_high_mask_s5 = ~{{(FRESH_W - LOW_W) {1'b0}}, low_mask_s5};
  assign op_low_mask_s5 = low_mask_s5;
  assign op_floor_s5 = floor_s5[FLOOR_W-1:0];
  assign unused_floor_bits = ^floor_s5[FRESH_W-1:FLOOR_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmt_valid_s6  <= 1'b0;
      st_valid_s6   <= 1'b0;
      count_read_s6 <= 1'b0;
      read_valid_s6 <= 1'b0;
    end else begin
      cmt_valid_s6  <= cmt_valid_s5 && !(replay_s7 && (chan_s5 == kill_chan));
      st_valid_s6   <= st_valid_s5;
      count_read_s6 <= count_read_s5;
      read_valid_s6 <= read_valid_s5;
    end
  end

  always @(posedge clk) begin
    chan_s6 <= chan_s5;
    entry_s6 <= entry_s5;
    end_idx_s6 <= end_idx_s5;
    read_chan_s6 <= read_chan_s5;
    requested_s6 <= requested_s5;
    mac_reason_s6 <= mac_reason_s5;
    mac_pass_s6 <= mac_pass_s5;
    fields_s6 <= fields_s5;
  end

  // a commit cancelled in the modify stage writes the value it read
  assign op_live_s6 = cmt_valid_s6 && !(replay_s7 && (chan_s6 == kill_chan));

  always @(posedge clk) begin
    hit_s6 <= hit_s5;
    count_index_s6 <= op_index_s5;
    early_reason_s6 <= early_reason_s5;
    dest_empty_s6 <= dest_empty_s5;
    secured_s6 <= secured_s5;
    rate_on_s6 <= rate_on_s5;
    over_s6 <= over_s5;
    state_idx_s6 <= state_idx_s5;
    source_s6 <= source_s5;
    handle_valid_s6 <= handle_valid_s5;
    handle_s6 <= handle_s5;
    dest_count_s6 <= dest_count_s5;
    dest_s6 <= dest_s5;
    enq_s6 <= enq_s5;
    delayed_s6 <= delayed_s5;
    delay_class_s6 <= delay_class_s5;
    stamp_s6 <= stamp_s5;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmt_valid_s7  <= 1'b0;
      st_valid_s7   <= 1'b0;
      count_read_s7 <= 1'b0;
      read_valid_s7 <= 1'b0;
    end else begin
      cmt_valid_s7  <= op_live_s6;
      st_valid_s7   <= st_valid_s6;
      count_read_s7 <= count_read_s6;
      read_valid_s7 <= read_valid_s6;
    end
  end

  always @(posedge clk) begin
    chan_s7 <= chan_s6;
    entry_s7 <= entry_s6;
    end_idx_s7 <= end_idx_s6;
    read_chan_s7 <= read_chan_s6;
    requested_s7 <= requested_s6;
    mac_reason_s7 <= mac_reason_s6;
    mac_pass_s7 <= mac_pass_s6;
    fields_s7 <= fields_s6;
  end

  always @(posedge clk) begin
    hit_s7 <= hit_s6;
    count_index_s7 <= count_index_s6;
    early_reason_s7 <= early_reason_s6;
    dest_empty_s7 <= dest_empty_s6;
    secured_s7 <= secured_s6;
    rate_on_s7 <= rate_on_s6;
    over_s7 <= over_s6;
    state_idx_s7 <= state_idx_s6;
    source_s7 <= source_s6;
    handle_valid_s7 <= handle_valid_s6;
    handle_s7 <= handle_s6;
    dest_count_s7 <= dest_count_s6;
    dest_s7 <= dest_s6;
    enq_s7 <= enq_s6;
    delayed_s7 <= delayed_s6;
    delay_class_s7 <= delay_class_s6;
    stamp_s7 <= stamp_s6;
  end

  // Outcome, in rule order. A secured PDU whose data was not stored never
  // went to the MAC unit and fails closed. A MAC result that does not stand
  // against the committed freshness is replayed instead of committed.
  assign mac_reason_ok_s7 = (mac_reason_s7 != RSN_SHORT_SECURED) &&
      (mac_reason_s7 != RSN_INVALID_KEY);

  always @(*) begin
    if (early_reason_s7 != RSN_NONE) begin
      reason_s7 = early_reason_s7;
    end else if (dest_empty_s7) begin
      reason_s7 = RSN_NO_ROUTE;
    end else if (!gen_ok_s7) begin
      reason_s7 = RSN_REPLACED;
    end else if (secured_s7 && !requested_s7) begin
      reason_s7 = RSN_MAC;
    end else if (secured_s7 && !mac_reason_ok_s7) begin
      reason_s7 = mac_reason_s7;
    end else if (secured_s7 && !fresh_ok_s7) begin
      reason_s7 = RSN_FRESHNESS;
    end else if (secured_s7 && !mac_pass_s7) begin
      reason_s7 = RSN_MAC;
    end else if (rate_on_s7 && (over_s7 || !rate_pass_s7)) begin
      reason_s7 = RSN_RATE;
    end else begin
      reason_s7 = RSN_NONE;
    end
  end

  assign replay_s7 = cmt_valid_s7 && (early_reason_s7 == RSN_NONE) && !dest_empty_s7 &&
      gen_ok_s7 && requested_s7 && mac_reason_ok_s7 && !stand_s7;
  assign kill_chan = chan_s7;
  assign accept_s7 = (reason_s7 == RSN_NONE);

  assign replay_valid = replay_s7;
  assign replay_chan = chan_s7;
  assign replay_entry = entry_s7;
  assign replay_end_idx = end_idx_s7;
  assign replay_ref = value_s7[STATE_FRESH_LSB+:FRESH_W];
  assign replay_fields = fields_s7;
  assign retire_valid = cmt_valid_s7 && !replay_s7;
  assign retire_chan = chan_s7;
  assign retire_entry = entry_s7;

  // reference reads return from the write stage
  genvar done_chan;
  generate
    for (done_chan = 0; done_chan < NUM_CHAN; done_chan = done_chan + 1) begin : g_read_done
      localparam [CHAN_W-1:0] CHAN_ID = done_chan;
      assign read_done[done_chan] = read_valid_s7 && (read_chan_s7 == CHAN_ID);
    end
  endgenerate

  assign read_fresh = value_s7[STATE_FRESH_LSB+:FRESH_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sta_ev_valid <= 1'b0;
      sta_ev_accept <= 1'b0;
      sta_ev_reason <= RSN_NONE;
      sta_ev_source <= {PORT_W{1'b0}};
      sta_ev_state_idx <= {STATE_IDX_W{1'b0}};
      sta_ref_valid <= 1'b0;
      sta_ref_handle <= {CELL_IDX_W{1'b0}};
      sta_ref_count <= {PORT_W{1'b0}};
      sta_out_valid <= 1'b0;
      sta_out_dest <= {NUM_PORT{1'b0}};
      sta_out_entry <= {ENQ_W{1'b0}};
      sta_out_delayed <= 1'b0;
      sta_out_delay_class <= {DELAY_CLASS_W{1'b0}};
      sta_out_stamp <= {STAMP_W{1'b0}};
      sta_st_done <= 1'b0;
      sta_st_rd_fresh <= {FRESH_W{1'b0}};
      sta_st_rd_rate_time <= {RATE_TIME_W{1'b0}};
      sta_st_rd_gen <= {GEN_W{1'b0}};
      count_valid_s8 <= 1'b0;
      count_read_s8 <= 1'b0;
    end else begin
      sta_ev_valid <= retire_valid;
      sta_ev_accept <= accept_s7;
      sta_ev_reason <= reason_s7;
      sta_ev_source <= source_s7;
      sta_ev_state_idx <= state_idx_s7;
      sta_ref_valid <= retire_valid && handle_valid_s7;
      sta_ref_handle <= handle_s7;
      sta_ref_count <= accept_s7 ? dest_count_s7 : {PORT_W{1'b0}};
      sta_out_valid <= retire_valid && accept_s7;
      sta_out_dest <= dest_s7;
      sta_out_entry <= enq_s7;
      sta_out_delayed <= delayed_s7;
      sta_out_delay_class <= delay_class_s7;
      sta_out_stamp <= stamp_s7;
      sta_st_done <= st_valid_s7;
      sta_st_rd_fresh <= value_s7[STATE_FRESH_LSB+:FRESH_W];
      sta_st_rd_rate_time <= value_s7[STATE_TIME_LSB+:RATE_TIME_W];
      sta_st_rd_gen <= value_s7[STATE_GEN_LSB+:GEN_W];
      count_valid_s8 <= retire_valid && hit_s7;
      count_read_s8 <= count_read_s7;
    end
  end

  // route counts: an outcome with a lookup hit, or a counter read
  always @(posedge clk) begin
    count_accept_s8 <= accept_s7;
    count_index_s8  <= count_index_s7;
  end

endmodule
