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
    gen_ok_s7,
    rate_pass_s7,
    value_s7,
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

  // result and key copies addressed by lookup tag, channel 4 holds fewer entries
  localparam RES_DEPTH = (NUM_CHAN - 1) * ROQ_ETH_DEPTH + ROQ_CAN_DEPTH;
  localparam RES_W = HIT_W + ACT_W;
  localparam [NUM_PORT-1:0] CAN_PORTS = (1 << NUM_CAN) - 1;
  localparam GROUP_W = 5;
  localparam NUM_GROUP = NUM_PORT / GROUP_W;
  localparam GROUP_COUNT_W = 3;
  localparam START_W = TIME_W - FRAC_W;
  localparam PROD_W = LEN_W + RATE_COST_W;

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
  output wire [ROQ_IDX_W-1:0] rd_entry;
  output wire [ROQ_IDX_W-1:0] rd_end_idx;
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
  input wire gen_ok_s7;
  input wire rate_pass_s7;
  input wire [STATE_W-1:0] value_s7;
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

  integer chan;
  integer port;
  integer group;

  // select
  wire st_take_s0;
  wire [NUM_CHAN-1:0] rr_grant_s0;
  reg [CHAN_W-1:0] chan_s0;
  reg [ROQ_IDX_W-1:0] entry_s0;
  reg [ROQ_IDX_W-1:0] end_idx_s0;

  // ram read
  reg cmt_valid_s1;
  reg [CHAN_W-1:0] chan_s1;
  reg [ROQ_IDX_W-1:0] entry_s1;
  reg [ROQ_IDX_W-1:0] end_idx_s1;
  reg st_valid_s1;
  reg [ST_OP_W-1:0] st_op_s1;
  reg [STATE_IDX_W-1:0] st_index_s1;
  reg [FRESH_W-1:0] st_fresh_s1;
  reg [RATE_TIME_W-1:0] st_time_s1;

  // decode and profile select
  reg cmt_valid_s2;
  reg [CHAN_W-1:0] chan_s2;
  reg st_valid_s2;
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

  // rate product
  reg cmt_valid_s3;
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

  assign st_take_s0 = csr_st_valid && sta_st_ready;

  cvy_sta_rr #(
      .N(NUM_CHAN)
  ) u_rr (
      .clk(clk),
      .rst_n(rst_n),
      .req(head_ready),
      .advance(!st_take_s0),
      .grant(rr_grant_s0)
  );

  assign cmt_grant = st_take_s0 ? {NUM_CHAN{1'b0}} : rr_grant_s0;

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
      cmt_valid_s1 <= 1'b0;
      st_valid_s1  <= 1'b0;
    end else begin
      cmt_valid_s1 <= |cmt_grant;
      st_valid_s1  <= st_take_s0;
    end
  end

  always @(posedge clk) begin
    chan_s1 <= chan_s0;
    entry_s1 <= entry_s0;
    end_idx_s1 <= end_idx_s0;
    st_op_s1 <= csr_st_op;
    st_index_s1 <= csr_st_index;
    st_fresh_s1 <= csr_st_fresh;
    st_time_s1 <= csr_st_rate_time;
  end

  // entry reads
  genvar read_chan;
  generate
    for (read_chan = 0; read_chan < NUM_CHAN; read_chan = read_chan + 1) begin : g_rd_en
      localparam [CHAN_W-1:0] CHAN_ID = read_chan;
      assign rd_en[read_chan] = cmt_valid_s1 && (chan_s1 == CHAN_ID);
    end
  endgenerate

  assign rd_entry   = entry_s1;
  assign rd_end_idx = end_idx_s1;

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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmt_valid_s2 <= 1'b0;
      st_valid_s2  <= 1'b0;
    end else begin
      cmt_valid_s2 <= cmt_valid_s1;
      st_valid_s2  <= st_valid_s1;
    end
  end

  always @(posedge clk) begin
    chan_s2 <= chan_s1;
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
      cmt_valid_s3 <= 1'b0;
      st_valid_s3  <= 1'b0;
    end else begin
      cmt_valid_s3 <= cmt_valid_s2;
      st_valid_s3  <= st_valid_s2;
    end
  end

  // an ethernet frame never goes to a CAN bus
  always @(posedge clk) begin
    hit_s3 <= (hit_s2 != HIT_NONE);
    ingress_reason_s3 <= (pdu_reason_s2 != RSN_NONE) ? pdu_reason_s2 : end_reason_s2;
    dest_s3 <= action_s2[ACT_DEST_LSB+:NUM_PORT] & (is_frame_s2 ? ~CAN_PORTS : {NUM_PORT{1'b1}});
    secured_s3 <= is_pdu_s2 && (action_s2[ACT_SEC_PROF_LSB+:PROF_W] != {PROF_W{1'b0}});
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
      cmt_valid_s4 <= 1'b0;
      st_valid_s4  <= 1'b0;
    end else begin
      cmt_valid_s4 <= cmt_valid_s3;
      st_valid_s4  <= st_valid_s3;
    end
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
      cmt_valid_s5 <= 1'b0;
      st_valid_s5  <= 1'b0;
    end else begin
      cmt_valid_s5 <= cmt_valid_s4;
      st_valid_s5  <= st_valid_s4;
    end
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

  // state operation: the generation and rate check of a hit, or a state command
  assign clean_s5 = (early_reason_s5 == RSN_NONE) && !dest_empty_s5 && !secured_s5;

  assign op_valid_s5 = (cmt_valid_s5 && hit_s5) || st_valid_s5;
  assign op_cmd_s5 = st_valid_s5;
  assign op_code_s5 = st_op_s5;
  assign op_index_s5 = st_valid_s5 ? st_index_s5 : state_idx_s5;
  assign op_gen_s5 = gen_s5;
  assign op_fresh_s5 = st_fresh_s5;
  assign op_time_s5 = st_time_s5;
  assign op_rate_s5 = clean_s5 && rate_on_s5 && !over_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmt_valid_s6 <= 1'b0;
      st_valid_s6  <= 1'b0;
    end else begin
      cmt_valid_s6 <= cmt_valid_s5;
      st_valid_s6  <= st_valid_s5;
    end
  end

  always @(posedge clk) begin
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
      cmt_valid_s7 <= 1'b0;
      st_valid_s7  <= 1'b0;
    end else begin
      cmt_valid_s7 <= cmt_valid_s6;
      st_valid_s7  <= st_valid_s6;
    end
  end

  always @(posedge clk) begin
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

  // outcome, in rule order. No MAC unit yet, so a secured PDU fails closed.
  always @(*) begin
    if (early_reason_s7 != RSN_NONE) begin
      reason_s7 = early_reason_s7;
    end else if (!gen_ok_s7) begin
      reason_s7 = RSN_REPLACED;
    end else if (dest_empty_s7) begin
      reason_s7 = RSN_NO_ROUTE;
    end else if (secured_s7) begin
      reason_s7 = RSN_MAC;
    end else if (rate_on_s7 && (over_s7 || !rate_pass_s7)) begin
      reason_s7 = RSN_RATE;
    end else begin
      reason_s7 = RSN_NONE;
    end
  end

  assign accept_s7 = (reason_s7 == RSN_NONE);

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
    end else begin
      sta_ev_valid <= cmt_valid_s7;
      sta_ev_accept <= accept_s7;
      sta_ev_reason <= reason_s7;
      sta_ev_source <= source_s7;
      sta_ev_state_idx <= state_idx_s7;
      sta_ref_valid <= cmt_valid_s7 && handle_valid_s7;
      sta_ref_handle <= handle_s7;
      sta_ref_count <= accept_s7 ? dest_count_s7 : {PORT_W{1'b0}};
      sta_out_valid <= cmt_valid_s7 && accept_s7;
      sta_out_dest <= dest_s7;
      sta_out_entry <= enq_s7;
      sta_out_delayed <= delayed_s7;
      sta_out_delay_class <= delay_class_s7;
      sta_out_stamp <= stamp_s7;
      sta_st_done <= st_valid_s7;
      sta_st_rd_fresh <= value_s7[STATE_FRESH_LSB+:FRESH_W];
      sta_st_rd_rate_time <= value_s7[STATE_TIME_LSB+:RATE_TIME_W];
      sta_st_rd_gen <= value_s7[STATE_GEN_LSB+:GEN_W];
    end
  end

endmodule
