module cvy_sta_fv (
    clk,
    key_req,
    key,
    key_stamp,
    key_frac,
    pdu_req,
    pdu_len,
    pdu_reason,
    end_req,
    end_reason,
    end_stamp,
    lk_ready,
    rsp_hit,
    rsp_action,
    st_req,
    st_op,
    st_index,
    st_fresh,
    st_rate_time,
    cnt_req,
    cnt_index,
    mac_room
);

  `include "cvy_defs.vh"

  // channels driven: the first Ethernet channel and the CAN channel
  localparam LANES = 2;
  localparam [CHAN_W-1:0] FIRST_CHAN = 0;
  localparam [CHAN_W-1:0] SECOND_CHAN = CHAN_CAN;
  localparam [LANES*CHAN_W-1:0] LANE_CHAN = {SECOND_CHAN, FIRST_CHAN};
  localparam SEQ_W = CELL_IDX_W - 1;
  localparam COUNT_W = 12;
  localparam LATENCY_MAX = 4;
  localparam LAT_W = 2;
  // cycles a complete head may wait for its outcome: the registered ready,
  // the round robin among the driven channels and a state command, and the
  // commit stages
  localparam WAIT_LIMIT = 16;

  input wire clk;
  input wire [LANES-1:0] key_req;
  input wire [LANES*KEY_W-1:0] key;
  input wire [LANES*STAMP_W-1:0] key_stamp;
  input wire [NUM_CHAN*FRAC_W-1:0] key_frac;
  input wire [LANES-1:0] pdu_req;
  input wire [LANES*LEN_W-1:0] pdu_len;
  input wire [LANES*REASON_W-1:0] pdu_reason;
  input wire [LANES-1:0] end_req;
  input wire [LANES*REASON_W-1:0] end_reason;
  input wire [LANES*STAMP_W-1:0] end_stamp;
  input wire lk_ready;
  input wire [HIT_W-1:0] rsp_hit;
  input wire [ACT_W-1:0] rsp_action;
  input wire st_req;
  input wire [ST_OP_W-1:0] st_op;
  input wire [STATE_IDX_W-1:0] st_index;
  input wire [FRESH_W-1:0] st_fresh;
  input wire [RATE_TIME_W-1:0] st_rate_time;
  input wire cnt_req;
  input wire [STATE_IDX_W-1:0] cnt_index;
  input wire [NUM_CHAN-1:0] mac_room;

  // one reset pulse at the start
  reg  started = 1'b0;
  wire rst_n = started;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // An optional opening phase sends fixed messages on the CAN channel at
  // full rate, so that a short bound still reaches its queue index wrap,
  // or with the lookup stalled, a full queue.
`ifdef FV_PUMP
  localparam PUMP_CYCLES = `FV_PUMP;
`else
  localparam PUMP_CYCLES = 0;
`endif
`ifdef FV_STALL
  localparam PUMP_LOOKUP = 1'b0;
`else
  localparam PUMP_LOOKUP = 1'b1;
`endif
  localparam CYCLE_W = 8;

  reg [CYCLE_W-1:0] cycle = {CYCLE_W{1'b0}};
  wire pump = (cycle < PUMP_CYCLES);

  always @(posedge clk) begin
    if (pump) begin
      cycle <= cycle + 1'b1;
    end
  end

  wire [LANES-1:0] key_want = pump ? {1'b1, 1'b0} : key_req;
  wire [LANES-1:0] pdu_want = pump ? {1'b1, 1'b0} : pdu_req;
  wire [LANES-1:0] end_want = pump ? {1'b1, 1'b0} : end_req;
  wire lk_take = pump ? PUMP_LOOKUP : lk_ready;
  wire st_want = !pump && st_req;
  wire cnt_want = !pump && cnt_req;
  wire [LANES*KEY_W-1:0] key_data = pump ? {(LANES * KEY_W) {1'b0}} : key;
  wire [LANES*STAMP_W-1:0] key_stamp_data = pump ? {(LANES * STAMP_W) {1'b0}} : key_stamp;
  wire [LANES*LEN_W-1:0] pdu_len_data = pump ? {(LANES * LEN_W) {1'b0}} : pdu_len;
  wire [LANES*REASON_W-1:0] pdu_reason_data = pump ? {(LANES * REASON_W) {1'b0}} : pdu_reason;
  wire [LANES*REASON_W-1:0] end_reason_data = pump ? {(LANES * REASON_W) {1'b0}} : end_reason;
  wire [LANES*STAMP_W-1:0] end_stamp_data = pump ? {(LANES * STAMP_W) {1'b0}} : end_stamp;
  wire [HIT_W-1:0] rsp_hit_data = pump ? HIT_NONE : rsp_hit;
  wire [ACT_W-1:0] rsp_action_data = pump ? {ACT_W{1'b0}} :
      (rsp_action & ~({{(ACT_W - PROF_W) {1'b0}}, {PROF_W{1'b1}}} << ACT_SEC_PROF_LSB));

  // arbitrary constants, held: the lookup latency (1 to LATENCY_MAX) and
  // the one entry whose data is followed to its outcome
  reg [LAT_W-1:0] latency_tap;
  reg watch_lane;
  reg [SEQ_W-1:0] watch_seq;

  always @(posedge clk) begin
    latency_tap <= latency_tap;
    watch_lane  <= watch_lane;
    watch_seq   <= watch_seq;
  end

  reg [NUM_CHAN-1:0] ing_key_valid;
  reg [NUM_CHAN*KEY_W-1:0] ing_key;
  reg [NUM_CHAN*STAMP_W-1:0] ing_key_stamp;
  reg [NUM_CHAN-1:0] ing_pdu_valid;
  reg [NUM_CHAN-1:0] ing_pdu_handle_valid;
  reg [NUM_CHAN*CELL_IDX_W-1:0] ing_pdu_handle;
  reg [NUM_CHAN*LEN_W-1:0] ing_pdu_len;
  reg [NUM_CHAN*REASON_W-1:0] ing_pdu_reason;
  reg [NUM_CHAN-1:0] ing_end_valid;
  reg [NUM_CHAN*REASON_W-1:0] ing_end_reason;
  reg [NUM_CHAN*STAMP_W-1:0] ing_end_stamp;
  wire sta_init_done;
  wire [NUM_CHAN-1:0] sta_room;
  wire sta_lk_valid;
  wire [KEY_W-1:0] sta_lk_key;
  wire [TAG_W-1:0] sta_lk_tag;
  wire lkp_rsp_valid;
  wire [TAG_W-1:0] lkp_rsp_tag;
  wire csr_st_valid;
  wire cnt_take;
  wire sta_st_ready;
  wire sta_st_done;
  wire [FRESH_W-1:0] sta_st_rd_fresh;
  wire [RATE_TIME_W-1:0] sta_st_rd_rate_time;
  wire [GEN_W-1:0] sta_st_rd_gen;
  wire sta_ref_valid;
  wire [CELL_IDX_W-1:0] sta_ref_handle;
  wire [PORT_W-1:0] sta_ref_count;
  wire sta_out_valid;
  wire [NUM_PORT-1:0] sta_out_dest;
  wire [ENQ_W-1:0] sta_out_entry;
  wire sta_out_delayed;
  wire [DELAY_CLASS_W-1:0] sta_out_delay_class;
  wire [STAMP_W-1:0] sta_out_stamp;
  wire sta_ev_valid;
  wire sta_ev_accept;
  wire [REASON_W-1:0] sta_ev_reason;
  wire [PORT_W-1:0] sta_ev_source;
  wire [STATE_IDX_W-1:0] sta_ev_state_idx;

  cvy_sta u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .sta_init_done(sta_init_done),
      .cfg_rate_mode({(NUM_PROF * RATE_MODE_W) {1'b0}}),
      .cfg_rate_cost({(NUM_PROF * RATE_COST_W) {1'b0}}),
      .cfg_rate_burst({(NUM_PROF * RATE_BURST_W) {1'b0}}),
      .cfg_sec_mac_len({(NUM_PROF * MAC_LEN_W) {1'b0}}),
      .cfg_sec_fresh_len({(NUM_PROF * FRESH_LEN_W) {1'b0}}),
      .cfg_sec_fresh_bits({(NUM_PROF * FRESH_BITS_W) {1'b0}}),
      .cfg_sec_window({(NUM_PROF * WINDOW_W) {1'b0}}),
      .ing_key_valid(ing_key_valid),
      .ing_key(ing_key),
      .ing_key_stamp(ing_key_stamp),
      .ing_key_frac(key_frac),
      .ing_pdu_valid(ing_pdu_valid),
      .ing_pdu_handle_valid(ing_pdu_handle_valid),
      .ing_pdu_handle(ing_pdu_handle),
      .ing_pdu_len(ing_pdu_len),
      .ing_pdu_reason(ing_pdu_reason),
      .ing_end_valid(ing_end_valid),
      .ing_end_reason(ing_end_reason),
      .ing_end_stamp(ing_end_stamp),
      .sta_room(sta_room),
      .sta_lk_valid(sta_lk_valid),
      .lkp_lk_ready(lk_take),
      .sta_lk_key(sta_lk_key),
      .sta_lk_tag(sta_lk_tag),
      .lkp_rsp_valid(lkp_rsp_valid),
      .lkp_rsp_tag(lkp_rsp_tag),
      .lkp_rsp_hit(rsp_hit_data),
      .lkp_rsp_action(rsp_action_data),
      .csr_st_valid(csr_st_valid),
      .sta_st_ready(sta_st_ready),
      .csr_st_op(st_op),
      .csr_st_index(st_index),
      .csr_st_fresh(st_fresh),
      .csr_st_rate_time(st_rate_time),
      .sta_st_done(sta_st_done),
      .csr_cnt_snap(1'b0),
      .csr_cnt_rd_valid(cnt_take),
      .csr_cnt_rd_index(cnt_index),
      .sta_cnt_swap(),
      .sta_cnt_rd_done(),
      .sta_cnt_rd_accept(),
      .sta_cnt_rd_drop(),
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
      .sta_mac_req_valid(),
      .sta_mac_req_chan(),
      .sta_mac_req_tag(),
      .sta_mac_req_replay(),
      .sta_mac_req_handle(),
      .sta_mac_req_len(),
      .sta_mac_req_mac_len(),
      .sta_mac_req_fresh_len(),
      .sta_mac_req_fresh_bits(),
      .sta_mac_req_window(),
      .sta_mac_req_key_idx(),
      .sta_mac_req_data_id(),
      .sta_mac_req_ref(),
      .sta_mac_req_chain(),
      .sta_mac_req_prev(),
      .mac_req_room(mac_room),
      .mac_res_valid(1'b0),
      .mac_res_chan({CHAN_W{1'b0}}),
      .mac_res_tag({TAG_W{1'b0}}),
      .mac_res_replay(1'b0),
      .mac_res_pass(1'b0),
      .mac_res_reason({REASON_W{1'b0}}),
      .mac_res_fresh({FRESH_W{1'b0}}),
      .mac_res_ref({FRESH_W{1'b0}}),
      .mac_cand_valid(1'b0),
      .mac_cand_chan({CHAN_W{1'b0}}),
      .mac_cand_tag({TAG_W{1'b0}}),
      .mac_cand_fresh({FRESH_W{1'b0}}),
      .mac_cand_use(1'b0),
      .mac_cand_next({FRESH_W{1'b0}})
  );

  // per driven channel: entries allocated, completed by a PDU message,
  // closed by an end message, looked up, and committed
  reg [COUNT_W-1:0] keys[0:LANES-1];
  reg [COUNT_W-1:0] pdus[0:LANES-1];
  reg [COUNT_W-1:0] closed[0:LANES-1];
  reg [COUNT_W-1:0] results[0:LANES-1];
  reg [COUNT_W-1:0] commits[0:LANES-1];
  reg [COUNT_W-1:0] waited[0:LANES-1];

  // ingress messages within the ingress contract: a key only with room, a
  // PDU only for an entry that has its key, an end only once every entry
  // it closes has its PDU. The handle names the channel and the entry's
  // place in the channel's order.
  wire [LANES-1:0] lane_key;
  wire [LANES-1:0] lane_pdu;
  wire [LANES-1:0] lane_end;
  wire [COUNT_W-1:0] keys_after[0:LANES-1];
  wire [COUNT_W-1:0] pdus_after[0:LANES-1];
  integer lane;
  integer chan;

  genvar gl;
  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_lane
      localparam CHAN = LANE_CHAN[gl*CHAN_W+:CHAN_W];
      assign lane_key[gl]   = key_want[gl] && sta_room[CHAN];
      assign keys_after[gl] = keys[gl] + lane_key[gl];
      assign lane_pdu[gl]   = pdu_want[gl] && (keys_after[gl] != pdus[gl]);
      assign pdus_after[gl] = pdus[gl] + lane_pdu[gl];
      assign lane_end[gl]   = end_want[gl] && (pdus_after[gl] == keys_after[gl]);
    end
  endgenerate

  always @(*) begin
    ing_key_valid = {NUM_CHAN{1'b0}};
    ing_key = {(NUM_CHAN * KEY_W) {1'b0}};
    ing_key_stamp = {(NUM_CHAN * STAMP_W) {1'b0}};
    ing_pdu_valid = {NUM_CHAN{1'b0}};
    ing_pdu_handle_valid = {NUM_CHAN{1'b0}};
    ing_pdu_handle = {(NUM_CHAN * CELL_IDX_W) {1'b0}};
    ing_pdu_len = {(NUM_CHAN * LEN_W) {1'b0}};
    ing_pdu_reason = {(NUM_CHAN * REASON_W) {1'b0}};
    ing_end_valid = {NUM_CHAN{1'b0}};
    ing_end_reason = {(NUM_CHAN * REASON_W) {1'b0}};
    ing_end_stamp = {(NUM_CHAN * STAMP_W) {1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      chan = LANE_CHAN[lane*CHAN_W+:CHAN_W];
      ing_key_valid[chan] = lane_key[lane];
      ing_key[chan*KEY_W+:KEY_W] = key_data[lane*KEY_W+:KEY_W];
      ing_key_stamp[chan*STAMP_W+:STAMP_W] = key_stamp_data[lane*STAMP_W+:STAMP_W];
      ing_pdu_valid[chan] = lane_pdu[lane];
      ing_pdu_handle_valid[chan] = 1'b1;
      ing_pdu_handle[chan*CELL_IDX_W+:CELL_IDX_W] = {lane[0], pdus[lane][SEQ_W-1:0]};
      ing_pdu_len[chan*LEN_W+:LEN_W] = pdu_len_data[lane*LEN_W+:LEN_W];
      ing_pdu_reason[chan*REASON_W+:REASON_W] = pdu_reason_data[lane*REASON_W+:REASON_W];
      ing_end_valid[chan] = lane_end[lane];
      ing_end_reason[chan*REASON_W+:REASON_W] = end_reason_data[lane*REASON_W+:REASON_W];
      ing_end_stamp[chan*STAMP_W+:STAMP_W] = end_stamp_data[lane*STAMP_W+:STAMP_W];
    end
  end

  // lookup: every accepted key answers after the fixed latency, in order
  reg [LATENCY_MAX-1:0] lk_line_valid;
  reg [LATENCY_MAX*TAG_W-1:0] lk_line_tag;
  wire lk_accept = sta_lk_valid && lk_take;

  always @(posedge clk) begin
    if (!rst_n) begin
      lk_line_valid <= {LATENCY_MAX{1'b0}};
      lk_line_tag   <= {(LATENCY_MAX * TAG_W) {1'b0}};
    end else begin
      lk_line_valid <= {lk_line_valid[LATENCY_MAX-2:0], lk_accept};
      lk_line_tag   <= {lk_line_tag[(LATENCY_MAX-1)*TAG_W-1:0], sta_lk_tag};
    end
  end

  assign lkp_rsp_valid = lk_line_valid[latency_tap];
  assign lkp_rsp_tag   = lk_line_tag[latency_tap*TAG_W+:TAG_W];

  // state commands and counter reads one at a time, as the register unit
  // issues them. The counters are cut, so a read counts as done once it
  // leaves the commit pipeline.
  reg  st_busy;
  reg  cnt_busy;
  wire st_take = csr_st_valid && sta_st_ready;

  assign csr_st_valid = st_want && !st_busy && !cnt_busy;
  assign cnt_take = cnt_want && !st_want && !st_busy && !cnt_busy;

  always @(posedge clk) begin
    if (!rst_n) begin
      st_busy <= 1'b0;
    end else if (st_take) begin
      st_busy <= 1'b1;
    end else if (sta_st_done) begin
      st_busy <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cnt_busy <= 1'b0;
    end else if (cnt_take) begin
      cnt_busy <= 1'b1;
    end else if (u_dut.count_read_s8) begin
      cnt_busy <= 1'b0;
    end
  end

  // commits seen at the outcome port
  wire ref_lane = sta_ref_handle[CELL_IDX_W-1];
  wire [SEQ_W-1:0] ref_seq = sta_ref_handle[SEQ_W-1:0];
  wire [LANES-1:0] committing;
  wire [LANES-1:0] head_complete;
  wire [LANES-1:0] result_lane;

  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_count
      localparam CHAN = LANE_CHAN[gl*CHAN_W+:CHAN_W];
      assign committing[gl] = sta_ref_valid && (ref_lane == gl);
      assign head_complete[gl] = (commits[gl] != keys[gl]) && (commits[gl] != pdus[gl]) &&
          (commits[gl] != closed[gl]) && (commits[gl] != results[gl]);
      assign result_lane[gl] = lkp_rsp_valid && (lkp_rsp_tag[TAG_W-1:ROQ_IDX_W] == CHAN);

      always @(posedge clk) begin
        if (!rst_n) begin
          keys[gl] <= {COUNT_W{1'b0}};
          pdus[gl] <= {COUNT_W{1'b0}};
          closed[gl] <= {COUNT_W{1'b0}};
          results[gl] <= {COUNT_W{1'b0}};
          commits[gl] <= {COUNT_W{1'b0}};
          waited[gl] <= {COUNT_W{1'b0}};
        end else begin
          keys[gl] <= keys_after[gl];
          pdus[gl] <= pdus_after[gl];
          if (lane_end[gl]) begin
            closed[gl] <= keys_after[gl];
          end
          if (result_lane[gl]) begin
            results[gl] <= results[gl] + 1'b1;
          end
          if (committing[gl]) begin
            commits[gl] <= commits[gl] + 1'b1;
          end
          waited[gl] <= (head_complete[gl] && !committing[gl]) ? waited[gl] + 1'b1 :
              {COUNT_W{1'b0}};
        end
      end

`ifdef FV_ORDER
      always @(*) begin
        if (rst_n) begin
          p_in_order : assert (!committing[gl] || ref_seq == commits[gl][SEQ_W-1:0]);
          p_allocated : assert (!committing[gl] || commits[gl] != keys[gl]);
          p_completed : assert (!committing[gl] || head_complete[gl]);
          p_not_stuck : assert (waited[gl] < WAIT_LIMIT);
        end
      end
`endif
    end
  endgenerate

  // the watched entry's messages, and the outcome they must give
  wire [COUNT_W-1:0] watch_count = {{(COUNT_W - SEQ_W) {1'b0}}, watch_seq};
  reg watch_pdu_seen;
  reg watch_end_seen;
  reg [REASON_W-1:0] watch_pdu_reason;
  reg [REASON_W-1:0] watch_end_reason;
  reg [STAMP_W-1:0] watch_end_stamp;
  wire [REASON_W-1:0] watch_reason = (watch_pdu_reason != RSN_NONE) ? watch_pdu_reason :
      watch_end_reason;
  wire watch_commit = sta_ref_valid && ref_lane == watch_lane && ref_seq == watch_seq;

  always @(posedge clk) begin
    if (!rst_n) begin
      watch_pdu_seen <= 1'b0;
      watch_end_seen <= 1'b0;
    end else begin
      if (lane_pdu[watch_lane] && pdus[watch_lane] == watch_count) begin
        watch_pdu_seen   <= 1'b1;
        watch_pdu_reason <= pdu_reason_data[watch_lane*REASON_W+:REASON_W];
      end
      if (lane_end[watch_lane] && !watch_end_seen && keys_after[watch_lane] > watch_count) begin
        watch_end_seen   <= 1'b1;
        watch_end_reason <= end_reason_data[watch_lane*REASON_W+:REASON_W];
        watch_end_stamp  <= end_stamp_data[watch_lane*STAMP_W+:STAMP_W];
      end
    end
  end

  // the driven channels are the only ones that commit
  wire [CHAN_W-1:0] rsp_chan = lkp_rsp_tag[TAG_W-1:ROQ_IDX_W];

`ifdef FORMAL
  // the route state is cut from the proof, and its sweep taken as done
  always @(*) begin
    assume (!rst_n || sta_init_done);
  end
`endif

`ifdef FV_ORDER
  always @(*) begin
    if (rst_n) begin
      p_outcome_has_handle : assert (sta_ev_valid == sta_ref_valid);
      p_driven_lookup :
      assert (!lkp_rsp_valid || rsp_chan == FIRST_CHAN || rsp_chan == SECOND_CHAN);
    end
  end
`endif

`ifdef FV_WATCH
  always @(*) begin
    if (rst_n) begin
      p_watch_reason :
      assert (!watch_commit || watch_reason == RSN_NONE || sta_ev_reason == watch_reason);
      p_watch_stamp : assert (!(watch_commit && sta_out_valid) || sta_out_stamp == watch_end_stamp);
    end
  end
`endif

`ifndef FORMAL
  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_outcome_has_handle :
  assert property (sta_ev_valid == sta_ref_valid);
  a_in_order_0 :
  assert property (committing[0] |-> ref_seq == commits[0][SEQ_W-1:0]);
  a_in_order_1 :
  assert property (committing[1] |-> ref_seq == commits[1][SEQ_W-1:0]);
  a_allocated_0 :
  assert property (committing[0] |-> commits[0] != keys[0]);
  a_allocated_1 :
  assert property (committing[1] |-> commits[1] != keys[1]);
  a_completed_0 :
  assert property (committing[0] |-> head_complete[0]);
  a_completed_1 :
  assert property (committing[1] |-> head_complete[1]);
  a_not_stuck_0 :
  assert property (waited[0] < WAIT_LIMIT);
  a_not_stuck_1 :
  assert property (waited[1] < WAIT_LIMIT);
  a_watch_reason :
  assert property (watch_commit && watch_reason != RSN_NONE |-> sta_ev_reason == watch_reason);
  a_watch_stamp :
  assert property (watch_commit && sta_out_valid |-> sta_out_stamp == watch_end_stamp);
`endif

endmodule
