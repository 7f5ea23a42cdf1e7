module cvy_mac (
    clk,
    rst_n,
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
    mac_cand_next,
    mac_rd_req_valid,
    mac_rd_req_ready,
    mac_rd_req_cell,
    mac_rd_req_tag,
    buf_mac_rsp_valid,
    buf_mac_rsp_tag,
    buf_mac_rsp_data,
    buf_mac_rsp_next,
    csr_key_valid,
    csr_key_index,
    csr_key_value,
    mac_key_ready,
    mac_key_done
);

  `include "cvy_defs.vh"

  localparam BLOCK_W = 128;
  localparam NUM_LANE = 20;
  localparam LANE_W = 5;
  localparam LANE_SPAN = 1 << LANE_W;
  localparam LANES_PER_CHAN = 4;
  localparam BLK_IDX_W = 3;
  localparam OP_W = 2;
  localparam OP_IDLE = 2'd0;
  localparam OP_BLOCK = 2'd1;
  localparam OP_ERROR = 2'd2;
  localparam OP_LOAD = 2'd3;
  localparam POS_W = 6;
  localparam AES_TAG_W = LANE_W + 2;
  localparam RES_W = TAG_W + 1 + REASON_W + MAC_LEN_W + BLOCK_W + 2 * FRESH_W + 1;
  localparam INFO_W = TAG_W + 1 + REASON_W + DATA_ID_W + 2 * POS_W + MAC_LEN_W + 1;
  localparam CALENDAR_LEAD = 7;
  localparam READ_LATENCY = 6;
  localparam CELL_LEAD = READ_LATENCY + 4;

  input wire clk;
  input wire rst_n;
  input wire sta_mac_req_valid;
  input wire [CHAN_W-1:0] sta_mac_req_chan;
  input wire [TAG_W-1:0] sta_mac_req_tag;
  input wire sta_mac_req_replay;
  input wire [CELL_IDX_W-1:0] sta_mac_req_handle;
  input wire [LEN_W-1:0] sta_mac_req_len;
  input wire [MAC_LEN_W-1:0] sta_mac_req_mac_len;
  input wire [FRESH_LEN_W-1:0] sta_mac_req_fresh_len;
  input wire [FRESH_BITS_W-1:0] sta_mac_req_fresh_bits;
  input wire [WINDOW_W-1:0] sta_mac_req_window;
  input wire [KEY_IDX_W-1:0] sta_mac_req_key_idx;
  input wire [DATA_ID_W-1:0] sta_mac_req_data_id;
  input wire [FRESH_W-1:0] sta_mac_req_ref;
  input wire sta_mac_req_chain;
  input wire [ROQ_IDX_W-1:0] sta_mac_req_prev;
  output wire [NUM_CHAN-1:0] mac_req_room;
  output wire mac_res_valid;
  output wire [CHAN_W-1:0] mac_res_chan;
  output wire [TAG_W-1:0] mac_res_tag;
  output wire mac_res_replay;
  output wire mac_res_pass;
  output wire [REASON_W-1:0] mac_res_reason;
  output wire [FRESH_W-1:0] mac_res_fresh;
  output wire [FRESH_W-1:0] mac_res_ref;
  output wire mac_cand_valid;
  output wire [CHAN_W-1:0] mac_cand_chan;
  output wire [TAG_W-1:0] mac_cand_tag;
  output wire [FRESH_W-1:0] mac_cand_fresh;
  output wire mac_cand_use;
  output wire [FRESH_W-1:0] mac_cand_next;
  output wire mac_rd_req_valid;
  input wire mac_rd_req_ready;
  output wire [CELL_IDX_W-1:0] mac_rd_req_cell;
  output wire [RD_TAG_W-1:0] mac_rd_req_tag;
  input wire buf_mac_rsp_valid;
  input wire [RD_TAG_W-1:0] buf_mac_rsp_tag;
  input wire [CELL_W-1:0] buf_mac_rsp_data;
  input wire [CELL_IDX_W-1:0] buf_mac_rsp_next;
  input wire csr_key_valid;
  input wire [KEY_IDX_W-1:0] csr_key_index;
  input wire [BLOCK_W-1:0] csr_key_value;
  output wire mac_key_ready;
  output reg mac_key_done;

  function [BLOCK_W-1:0] double;
    input [BLOCK_W-1:0] value;
    begin
      double = {value[BLOCK_W-2:0], 1'b0} ^ (value[BLOCK_W-1] ? 128'h87 : 128'h0);
    end
  endfunction

  integer i;
  integer m;
  integer n;
  genvar l;

  // lane state
  reg [NUM_LANE-1:0] lane_busy;
  reg [NUM_LANE-1:0] lane_setup;
  reg [NUM_LANE-1:0] lane_error;
  reg [NUM_LANE-1:0] lane_two_cells;
  reg [NUM_LANE-1:0] lane_cell0;
  reg [NUM_LANE-1:0] lane_cell1;
  reg [NUM_LANE-1:0] lane_cand;
  reg [NUM_LANE-1:0] lane_plain;
  reg [BLK_IDX_W-1:0] lane_block[0:NUM_LANE-1];
  reg [BLK_IDX_W-1:0] lane_blocks[0:NUM_LANE-1];
  reg [BLK_IDX_W-1:0] lane_fresh_block[0:NUM_LANE-1];
  reg [ROQ_IDX_W-1:0] lane_entry[0:NUM_LANE-1];
  wire [LANE_SPAN-1:0] lane_two_cells_span;

  // request: the free lane of the channel whose turn comes first once the
  // first cell can be in
  wire [NUM_CHAN*LANES_PER_CHAN-1:0] chan_free;
  wire [NUM_LANE-1:0] lane_pick;
  wire [NUM_LANE-1:0] req_onehot;
  (* keep *) reg [NUM_LANE-1:0] turn_ahead_ring;
  reg [LANE_W-1:0] req_lane;
  wire req_accept;

  generate
    for (l = 0; l < NUM_CHAN; l = l + 1) begin : g_room
      assign chan_free[l*LANES_PER_CHAN+:LANES_PER_CHAN] =
          ~{lane_busy[l+15], lane_busy[l+10], lane_busy[l+5], lane_busy[l]};
      assign mac_req_room[l] = |chan_free[l*LANES_PER_CHAN+:LANES_PER_CHAN];
    end
  endgenerate

  // One-hot lane at s1 when the first cell of a request taken now can be
  // in, if the buffer answers within READ_LATENCY cycles. The ring is the
  // calendar ring turned by CELL_LEAD lanes and carries keep, or synthesis
  // joins the two.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_ahead_ring <= {{(NUM_LANE - 1) {1'b0}}, 1'b1} << ((CALENDAR_LEAD + CELL_LEAD) % NUM_LANE);
    end else begin
      turn_ahead_ring <= {turn_ahead_ring[NUM_LANE-2:0], turn_ahead_ring[NUM_LANE-1]};
    end
  end

  // The choice is made from registers alone for every channel, so the
  // request's channel only selects it. The channel's first lane in calendar
  // order is the one whose turn is among the next five.
  generate
    for (l = 0; l < NUM_CHAN; l = l + 1) begin : g_pick
      wire [LANES_PER_CHAN-1:0] free;
      wire [LANES_PER_CHAN-1:0] first;
      wire [LANES_PER_CHAN-1:0] pick;
      genvar j;
      genvar k;

      assign free = chan_free[l*LANES_PER_CHAN+:LANES_PER_CHAN];

      for (j = 0; j < LANES_PER_CHAN; j = j + 1) begin : g_first
        wire [NUM_CHAN-1:0] turns;

        for (k = 0; k < NUM_CHAN; k = k + 1) begin : g_turn
          assign turns[k] = turn_ahead_ring[(l+5*j+NUM_LANE-k)%NUM_LANE];
        end

        assign first[j] = |turns;
      end

      // first free lane from the first one on, in calendar order
      for (j = 0; j < LANES_PER_CHAN; j = j + 1) begin : g_lane
        assign pick[j] = free[j] & (first[j] |
            first[(j+3)%4] & ~free[(j+3)%4] |
            first[(j+2)%4] & ~free[(j+2)%4] & ~free[(j+3)%4] |
            first[(j+1)%4] & ~free[(j+1)%4] & ~free[(j+2)%4] & ~free[(j+3)%4]);
        assign lane_pick[l+5*j] = pick[j];
      end
    end
  endgenerate

  generate
    for (l = 0; l < NUM_LANE; l = l + 1) begin : g_req_lane
      localparam integer LANE_CHAN_NUM = l % NUM_CHAN;
      localparam [CHAN_W-1:0] LANE_CHAN = LANE_CHAN_NUM[CHAN_W-1:0];
      assign req_onehot[l] = sta_mac_req_valid & lane_pick[l] & (sta_mac_req_chan == LANE_CHAN);
    end
  endgenerate

  always @(*) begin
    req_lane = {LANE_W{1'b0}};
    for (m = 0; m < NUM_LANE; m = m + 1) begin
      req_lane = req_lane | ({LANE_W{req_onehot[m]}} & m[LANE_W-1:0]);
    end
  end

  assign req_accept = |req_onehot;

  // a1: lengths against the profile, key read
  reg alloc_a1;
  reg [LANE_W-1:0] lane_a1;
  reg [TAG_W-1:0] tag_a1;
  reg replay_a1;
  reg [CELL_IDX_W-1:0] handle_a1;
  reg [LEN_W-1:0] len_a1;
  reg [MAC_LEN_W-1:0] mac_len_a1;
  reg [FRESH_LEN_W-1:0] fresh_len_a1;
  reg [FRESH_BITS_W-1:0] fresh_bits_a1;
  reg [WINDOW_W-1:0] window_a1;
  reg [KEY_IDX_W-1:0] key_idx_a1;
  reg [DATA_ID_W-1:0] data_id_a1;
  reg [FRESH_W-1:0] ref_a1;
  reg [CHAN_W-1:0] chan_a1;
  reg chain_a1;
  reg [ROQ_IDX_W-1:0] prev_a1;
  reg [NUM_KEY-1:0] key_loaded;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_a1 <= 1'b0;
    end else begin
      alloc_a1 <= req_accept;
    end
  end

  always @(posedge clk) begin
    lane_a1       <= req_lane;
    tag_a1        <= sta_mac_req_tag;
    replay_a1     <= sta_mac_req_replay;
    handle_a1     <= sta_mac_req_handle;
    len_a1        <= sta_mac_req_len;
    mac_len_a1    <= sta_mac_req_mac_len;
    fresh_len_a1  <= sta_mac_req_fresh_len;
    fresh_bits_a1 <= sta_mac_req_fresh_bits;
    window_a1     <= sta_mac_req_window;
    key_idx_a1    <= sta_mac_req_key_idx;
    data_id_a1    <= sta_mac_req_data_id;
    ref_a1        <= sta_mac_req_ref;
    chan_a1       <= sta_mac_req_chan;
    chain_a1      <= sta_mac_req_chain;
    prev_a1       <= sta_mac_req_prev;
  end

  // the request's entry stays with its lane until the lane is taken again
  always @(posedge clk) begin
    for (i = 0; i < NUM_LANE; i = i + 1) begin
      if (req_onehot[i]) begin
        lane_entry[i] <= sta_mac_req_tag[ROQ_IDX_W-1:0];
      end
    end
  end

  // A chained request names an older request of its channel, which is
  // still in one of the channel's lanes.
  wire [NUM_LANE-1:0] source_match_a1;
  reg  [  LANE_W-1:0] source_a1;

  generate
    for (l = 0; l < NUM_LANE; l = l + 1) begin : g_source
      localparam integer LANE_CHAN_NUM = l % NUM_CHAN;
      localparam [CHAN_W-1:0] LANE_CHAN = LANE_CHAN_NUM[CHAN_W-1:0];
      assign source_match_a1[l] = lane_busy[l] && (chan_a1 == LANE_CHAN) &&
          (lane_entry[l] == prev_a1);
    end
  endgenerate

  always @(*) begin
    source_a1 = {LANE_W{1'b0}};
    for (i = 0; i < NUM_LANE; i = i + 1) begin
      if (source_match_a1[i]) begin
        source_a1 = i[LANE_W-1:0];
      end
    end
  end

  wire [LEN_W-1:0] trailer_a1;
  wire [POS_W-1:0] payload_a1;
  wire short_a1;
  wire fetch_a1;

  assign trailer_a1 = {{(LEN_W - MAC_LEN_W) {1'b0}}, mac_len_a1} + {{(LEN_W - FRESH_LEN_W) {1'b0}}, fresh_len_a1};
  assign payload_a1 = len_a1[POS_W-1:0] - trailer_a1[POS_W-1:0];
  assign short_a1 = (len_a1 < trailer_a1);
  assign fetch_a1 = alloc_a1 & ~short_a1 & key_loaded[key_idx_a1];

  // a2: lane record written, first cell requested
  reg alloc_a2;
  reg [LANE_W-1:0] lane_a2;
  reg [TAG_W-1:0] tag_a2;
  reg replay_a2;
  reg [REASON_W-1:0] reason_a2;
  reg two_cells_a2;
  reg [POS_W-1:0] payload_a2;
  reg [POS_W-1:0] mac_pos_a2;
  reg [MAC_LEN_W-1:0] mac_len_a2;
  reg [FRESH_LEN_W-1:0] fresh_len_a2;
  reg [FRESH_BITS_W-1:0] fresh_bits_a2;
  reg [WINDOW_W-1:0] window_a2;
  reg [DATA_ID_W-1:0] data_id_a2;
  reg [FRESH_W-1:0] ref_a2;
  reg chain_a2;
  reg [LANE_W-1:0] source_a2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_a2 <= 1'b0;
    end else begin
      alloc_a2 <= alloc_a1;
    end
  end

  always @(posedge clk) begin
    lane_a2       <= lane_a1;
    tag_a2        <= tag_a1;
    replay_a2     <= replay_a1;
    two_cells_a2  <= (len_a1 > CELL_BYTES);
    payload_a2    <= payload_a1;
    mac_pos_a2    <= payload_a1 + {{(POS_W - FRESH_LEN_W) {1'b0}}, fresh_len_a1};
    mac_len_a2    <= mac_len_a1;
    fresh_len_a2  <= fresh_len_a1;
    fresh_bits_a2 <= fresh_bits_a1;
    window_a2     <= window_a1;
    data_id_a2    <= data_id_a1;
    ref_a2        <= ref_a1;
    chain_a2      <= chain_a1 & (|source_match_a1);
    source_a2     <= source_a1;
    if (short_a1) begin
      reason_a2 <= RSN_SHORT_SECURED;
    end else if (!key_loaded[key_idx_a1]) begin
      reason_a2 <= RSN_INVALID_KEY;
    end else begin
      reason_a2 <= RSN_NONE;
    end
  end

  wire [POS_W:0] message_end_a2;
  wire [BLK_IDX_W-1:0] blocks_a2;
  wire [BLK_IDX_W-1:0] fresh_block_a2;
  wire complete_a2;
  wire [INFO_W-1:0] info_wdata;
  wire error_a2;

  assign message_end_a2 = {1'b0, payload_a2} + 7'd10;
  assign blocks_a2 = message_end_a2[POS_W:4] + {2'b00, |message_end_a2[3:0]};
  assign complete_a2 = (message_end_a2[3:0] == 4'd0);
  // the freshness starts at message byte payload + 2
  assign fresh_block_a2 = {1'b0, payload_a2[POS_W-1:4]} + {2'b00, &payload_a2[3:1]};
  assign error_a2 = (reason_a2 != RSN_NONE);
  assign info_wdata = {
    tag_a2, replay_a2, reason_a2, data_id_a2, payload_a2, mac_pos_a2, mac_len_a2, complete_a2
  };

  // key memory, key beside its first subkey
  wire [2*BLOCK_W-1:0] key_entry_a2;
  reg key_wr_en;
  reg [KEY_IDX_W-1:0] key_wr_index;
  reg [2*BLOCK_W-1:0] key_wr_data;

  cvy_ram_tp #(
      .DEPTH(NUM_KEY),
      .WIDTH(2 * BLOCK_W)
  ) u_keys (
      .clk(clk),
      .rd_en(alloc_a1),
      .rd_addr(key_idx_a1),
      .rd_data(key_entry_a2),
      .wr_en(key_wr_en),
      .wr_addr(key_wr_index),
      .wr_data(key_wr_data)
  );

  // lane records and keys, latched at allocation
  wire [LANE_W-1:0] lane_s1;
  wire [INFO_W-1:0] info_s2;
  wire [LANE_W-1:0] key_rd_lane_s6;
  wire [2*BLOCK_W-1:0] lane_key_s7;

  cvy_ram_tp #(
      .DEPTH(NUM_LANE),
      .WIDTH(INFO_W)
  ) u_info (
      .clk(clk),
      .rd_en(1'b1),
      .rd_addr(lane_s1),
      .rd_data(info_s2),
      .wr_en(alloc_a2),
      .wr_addr(lane_a2),
      .wr_data(info_wdata)
  );

  cvy_ram_tp #(
      .DEPTH(NUM_LANE),
      .WIDTH(2 * BLOCK_W)
  ) u_lane_keys (
      .clk(clk),
      .rd_en(1'b1),
      .rd_addr(key_rd_lane_s6),
      .rd_data(lane_key_s7),
      .wr_en(alloc_a2),
      .wr_addr(lane_a2),
      .wr_data(key_entry_a2)
  );

  // cell fetch
  wire [CELL_W-1:0] cell0_s2;
  wire [CELL_W-1:0] cell1_s2;
  wire arrive_valid;
  wire [LANE_W-1:0] arrive_lane;
  wire arrive_second;
  wire [CELL_W-1:0] arrive_data;
  wire cand_take_valid;
  wire [LANE_W-1:0] cand_take_lane;
  wire [LANE_W-1:0] fresh_rd_lane_s5;
  wire [FRESH_W-1:0] fresh_s6;
  wire [FRESH_W-1:0] ref_s6;
  wire window_ok_s6;

  cvy_mac_fetch u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .first_valid(fetch_a1),
      .first_cell(handle_a1),
      .first_lane(lane_a1),
      .lane_two_cells(lane_two_cells_span),
      .rd_lane_s1(lane_s1),
      .cell0_s2(cell0_s2),
      .cell1_s2(cell1_s2),
      .arrive_valid(arrive_valid),
      .arrive_lane(arrive_lane),
      .arrive_second(arrive_second),
      .arrive_data(arrive_data),
      .mac_rd_req_valid(mac_rd_req_valid),
      .mac_rd_req_ready(mac_rd_req_ready),
      .mac_rd_req_cell(mac_rd_req_cell),
      .mac_rd_req_tag(mac_rd_req_tag),
      .buf_mac_rsp_valid(buf_mac_rsp_valid),
      .buf_mac_rsp_tag(buf_mac_rsp_tag),
      .buf_mac_rsp_data(buf_mac_rsp_data),
      .buf_mac_rsp_next(buf_mac_rsp_next)
  );

  // candidate freshness as soon as the cells are in, kept for the lane
  cvy_mac_cand u_cand (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(alloc_a2),
      .alloc_lane(lane_a2),
      .alloc_tag(tag_a2),
      .alloc_error(error_a2),
      .alloc_two_cells(two_cells_a2),
      .alloc_payload_len(payload_a2),
      .alloc_fresh_len(fresh_len_a2),
      .alloc_fresh_bits(fresh_bits_a2),
      .alloc_window(window_a2),
      .alloc_ref(ref_a2),
      .alloc_chain(chain_a2),
      .alloc_source(source_a2),
      .buf_mac_rsp_valid(buf_mac_rsp_valid),
      .buf_mac_rsp_tag(buf_mac_rsp_tag),
      .arrive_valid(arrive_valid),
      .arrive_data(arrive_data),
      .take_valid(cand_take_valid),
      .take_lane(cand_take_lane),
      .rd_lane_s5(fresh_rd_lane_s5),
      .fresh_s6(fresh_s6),
      .ref_s6(ref_s6),
      .window_ok_s6(window_ok_s6),
      .mac_cand_valid(mac_cand_valid),
      .mac_cand_chan(mac_cand_chan),
      .mac_cand_tag(mac_cand_tag),
      .mac_cand_fresh(mac_cand_fresh),
      .mac_cand_use(mac_cand_use),
      .mac_cand_next(mac_cand_next)
  );

  // calendar: the lane at s1 issues CALENDAR_LEAD cycles later
  reg [LANE_W-1:0] calendar;
  (* keep *) reg [NUM_LANE-1:0] calendar_ring;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      calendar <= CALENDAR_LEAD;
    end else if (calendar == NUM_LANE - 1) begin
      calendar <= {LANE_W{1'b0}};
    end else begin
      calendar <= calendar + 1'b1;
    end
  end

  // The binary count addresses the lane memories. The lane registers are
  // read and written through the ring, so no decode of the count sits
  // between their outputs and inputs.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      calendar_ring <= {{(NUM_LANE - 1) {1'b0}}, 1'b1} << CALENDAR_LEAD;
    end else begin
      calendar_ring <= {calendar_ring[NUM_LANE-2:0], calendar_ring[NUM_LANE-1]};
    end
  end

  assign lane_s1 = calendar;

  // key load command, issued in the next slot whatever its lane does
  reg key_pending;
  reg key_in_flight;
  reg [KEY_IDX_W-1:0] key_index;
  reg [BLOCK_W-1:0] key_value;

  assign mac_key_ready = ~key_pending & ~key_in_flight;

  // s1: what the lane does in this slot
  reg ready_s1;
  reg error_s1;
  reg [BLK_IDX_W-1:0] block_s1;
  reg last_s1;
  reg [OP_W-1:0] op_s1;

  // lane state, each lane on its own registers
  wire [NUM_LANE-1:0] lane_ready;
  wire [NUM_LANE-1:0] lane_last;
  wire [NUM_LANE-1:0] lane_plain_next;
  wire [NUM_LANE-1:0] lane_issue;

  generate
    for (l = 0; l < NUM_LANE; l = l + 1) begin : g_lane_state
      // Blocks before the freshness bytes go as soon as the cell they read
      // is in, the first two of a PDU without its second cell. The others
      // wait for the candidate, which comes only after every cell.
      assign lane_ready[l] = lane_busy[l] & lane_setup[l] & (lane_cand[l] | (lane_plain[l] & lane_cell0[l] &
          (lane_cell1[l] | ~lane_two_cells[l] | (lane_block[l] < 3'd2))));
      assign lane_last[l] = (lane_block[l] == lane_blocks[l] - 1'b1);

      // the lane's next block holds no freshness byte
      assign lane_plain_next[l] = (lane_block[l] + 1'b1 < lane_fresh_block[l]);

      assign lane_issue[l] = calendar_ring[l] & ~key_pending & lane_ready[l] & ~lane_error[l];
    end

    for (l = 0; l < LANE_SPAN; l = l + 1) begin : g_lane_span
      if (l < NUM_LANE) begin : g_lane
        assign lane_two_cells_span[l] = lane_two_cells[l];
      end else begin : g_pad
        assign lane_two_cells_span[l] = 1'b0;
      end
    end
  endgenerate

  // the slot's lane, selected by the ring
  always @(*) begin
    ready_s1 = 1'b0;
    error_s1 = 1'b0;
    block_s1 = {BLK_IDX_W{1'b0}};
    last_s1  = 1'b0;
    for (n = 0; n < NUM_LANE; n = n + 1) begin
      ready_s1 = ready_s1 | (calendar_ring[n] & lane_ready[n]);
      error_s1 = error_s1 | (calendar_ring[n] & lane_error[n]);
      block_s1 = block_s1 | ({BLK_IDX_W{calendar_ring[n]}} & lane_block[n]);
      last_s1  = last_s1 | (calendar_ring[n] & lane_last[n]);
    end
  end

  // a key load takes the slot from its lane, which issues one turn later
  always @(*) begin
    if (key_pending) begin
      op_s1 = OP_LOAD;
    end else if (ready_s1 & error_s1) begin
      op_s1 = OP_ERROR;
    end else if (ready_s1) begin
      op_s1 = OP_BLOCK;
    end else begin
      op_s1 = OP_IDLE;
    end
  end

  // a lane is given up only after its last block has read the lane key at s6
  reg [6:2] release_pipe;
  wire release_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_pipe <= 5'b00000;
    end else begin
      release_pipe <= {release_pipe[5:2], (op_s1 == OP_ERROR) | ((op_s1 == OP_BLOCK) & last_s1)};
    end
  end

  assign release_s6 = release_pipe[6];

  // lane state updates: allocation, arrival, slot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_busy <= {NUM_LANE{1'b0}};
      lane_setup <= {NUM_LANE{1'b0}};
      lane_error <= {NUM_LANE{1'b0}};
      lane_two_cells <= {NUM_LANE{1'b0}};
      lane_cell0 <= {NUM_LANE{1'b0}};
      lane_cell1 <= {NUM_LANE{1'b0}};
      lane_cand <= {NUM_LANE{1'b0}};
      lane_plain <= {NUM_LANE{1'b0}};
      for (i = 0; i < NUM_LANE; i = i + 1) begin
        lane_block[i] <= {BLK_IDX_W{1'b0}};
        lane_blocks[i] <= {BLK_IDX_W{1'b0}};
        lane_fresh_block[i] <= {BLK_IDX_W{1'b0}};
      end
    end else begin
      if (release_s6) begin
        lane_busy[key_rd_lane_s6] <= 1'b0;
      end
      for (i = 0; i < NUM_LANE; i = i + 1) begin
        if (lane_issue[i]) begin
          lane_block[i] <= lane_block[i] + 1'b1;
          lane_plain[i] <= lane_plain_next[i];
        end
        if (req_onehot[i]) begin
          lane_busy[i]  <= 1'b1;
          lane_setup[i] <= 1'b0;
          lane_cell0[i] <= 1'b0;
          lane_cell1[i] <= 1'b0;
          lane_cand[i]  <= 1'b0;
        end
      end
      if (alloc_a2) begin
        lane_setup[lane_a2] <= 1'b1;
        lane_error[lane_a2] <= error_a2;
        lane_two_cells[lane_a2] <= two_cells_a2;
        lane_block[lane_a2] <= {BLK_IDX_W{1'b0}};
        lane_blocks[lane_a2] <= blocks_a2;
        lane_fresh_block[lane_a2] <= fresh_block_a2;
        lane_plain[lane_a2] <= ~error_a2 & (fresh_block_a2 != {BLK_IDX_W{1'b0}});
      end
      if (arrive_valid & ~arrive_second) begin
        lane_cell0[arrive_lane] <= 1'b1;
      end
      if (arrive_valid & arrive_second) begin
        lane_cell1[arrive_lane] <= 1'b1;
      end
      if (cand_take_valid) begin
        lane_cand[cand_take_lane] <= 1'b1;
      end
    end
  end

  // slot pipeline and cipher
  wire [TAG_W-1:0] info_tag_s2;
  wire info_replay_s2;
  wire [REASON_W-1:0] info_reason_s2;
  wire [DATA_ID_W-1:0] info_data_id_s2;
  wire [POS_W-1:0] info_payload_len_s2;
  wire [POS_W-1:0] info_mac_pos_s2;
  wire [MAC_LEN_W-1:0] info_mac_len_s2;
  wire info_complete_s2;
  wire aes_in_valid;
  wire [BLOCK_W-1:0] aes_in_state;
  wire [BLOCK_W-1:0] aes_in_key;
  wire [AES_TAG_W-1:0] aes_in_tag;
  wire aes_out_valid;
  wire [BLOCK_W-1:0] aes_out_block;
  wire [AES_TAG_W-1:0] aes_out_tag;
  wire res_wr_en;
  wire [LANE_W-1:0] res_wr_lane;
  wire [RES_W-1:0] res_wr_data;
  wire [LANE_W-1:0] res_rd_lane;

  assign {
    info_tag_s2,
    info_replay_s2,
    info_reason_s2,
    info_data_id_s2,
    info_payload_len_s2,
    info_mac_pos_s2,
    info_mac_len_s2,
    info_complete_s2
  } = info_s2;

  cvy_mac_slot u_slot (
      .clk(clk),
      .rst_n(rst_n),
      .op_s1(op_s1),
      .lane_s1(lane_s1),
      .block_s1(block_s1),
      .last_s1(last_s1),
      .info_tag_s2(info_tag_s2),
      .info_replay_s2(info_replay_s2),
      .info_reason_s2(info_reason_s2),
      .info_data_id_s2(info_data_id_s2),
      .info_payload_len_s2(info_payload_len_s2),
      .info_mac_pos_s2(info_mac_pos_s2),
      .info_mac_len_s2(info_mac_len_s2),
      .info_complete_s2(info_complete_s2),
      .data_s2({cell1_s2, cell0_s2}),
      .fresh_rd_lane_s5(fresh_rd_lane_s5),
      .fresh_s6(fresh_s6),
      .ref_s6(ref_s6),
      .window_ok_s6(window_ok_s6),
      .key_rd_lane_s6(key_rd_lane_s6),
      .lane_key_s7(lane_key_s7),
      .load_key(key_value),
      .chain_valid(aes_out_valid & ~aes_out_tag[LANE_W] & ~aes_out_tag[LANE_W+1]),
      .chain_block(aes_out_block),
      .aes_in_valid(aes_in_valid),
      .aes_in_state(aes_in_state),
      .aes_in_key(aes_in_key),
      .aes_in_tag(aes_in_tag),
      .res_wr_en(res_wr_en),
      .res_wr_lane(res_wr_lane),
      .res_wr_data(res_wr_data),
      .res_rd_lane(res_rd_lane)
  );

  cvy_mac_aes #(
      .TAG_W(AES_TAG_W)
  ) u_aes (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(aes_in_valid),
      .in_state(aes_in_state),
      .in_key(aes_in_key),
      .in_tag(aes_in_tag),
      .out_valid(aes_out_valid),
      .out_block(aes_out_block),
      .out_tag(aes_out_tag)
  );

  // key load: zero block out, subkey stored beside the key
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_pending <= 1'b0;
      key_in_flight <= 1'b0;
      key_wr_en <= 1'b0;
      mac_key_done <= 1'b0;
      key_loaded <= {NUM_KEY{1'b0}};
    end else begin
      key_wr_en <= 1'b0;
      mac_key_done <= 1'b0;
      if (csr_key_valid & mac_key_ready) begin
        key_pending <= 1'b1;
      end
      if (op_s1 == OP_LOAD) begin
        key_pending   <= 1'b0;
        key_in_flight <= 1'b1;
      end
      // done in the cycle of the key write, so a request accepted then reads the new key
      if (aes_out_valid & aes_out_tag[LANE_W+1]) begin
        key_wr_en <= 1'b1;
        mac_key_done <= 1'b1;
      end
      if (key_wr_en) begin
        key_in_flight <= 1'b0;
        key_loaded[key_index] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (csr_key_valid & mac_key_ready) begin
      key_index <= csr_key_index;
      key_value <= csr_key_value;
    end
    key_wr_index <= key_index;
    key_wr_data  <= {key_value, double(aes_out_block)};
  end

  // results
  cvy_mac_check u_check (
      .clk(clk),
      .rst_n(rst_n),
      .aes_out_valid(aes_out_valid),
      .aes_out_block(aes_out_block),
      .aes_out_tag(aes_out_tag),
      .res_wr_en(res_wr_en),
      .res_wr_lane(res_wr_lane),
      .res_wr_data(res_wr_data),
      .res_rd_lane(res_rd_lane),
      .mac_res_valid(mac_res_valid),
      .mac_res_chan(mac_res_chan),
      .mac_res_tag(mac_res_tag),
      .mac_res_replay(mac_res_replay),
      .mac_res_pass(mac_res_pass),
      .mac_res_reason(mac_res_reason),
      .mac_res_fresh(mac_res_fresh),
      .mac_res_ref(mac_res_ref)
  );

endmodule
