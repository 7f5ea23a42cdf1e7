module cvy_mac_chk (
    clk,
    rst_n,
    sta_mac_req_valid,
    sta_mac_req_chan,
    sta_mac_req_tag,
    sta_mac_req_len,
    sta_mac_req_mac_len,
    sta_mac_req_fresh_len,
    sta_mac_req_fresh_bits,
    mac_req_room,
    mac_res_valid,
    mac_res_chan,
    mac_res_tag,
    mac_cand_valid,
    mac_cand_chan,
    mac_cand_tag,
    mac_rd_req_valid,
    mac_rd_req_ready,
    mac_rd_req_cell,
    mac_rd_req_tag,
    buf_mac_rsp_valid,
    buf_mac_rsp_tag,
    csr_key_valid,
    mac_key_ready,
    mac_key_done,
    aes_in_valid,
    aes_in_tag,
    aes_out_valid,
    aes_out_tag,
    op_s1,
    lane_s1,
    block_s1,
    calendar_ring,
    turn_ahead_ring,
    alloc_a1,
    chain_a1,
    source_match_a1
);

  localparam NUM_CHAN = 5;
  localparam NUM_LANE = 20;
  localparam LANE_W = 5;
  localparam AES_TAG_W = 7;
  localparam MAX_LEN = 64;

  input logic clk;
  input logic rst_n;
  input logic sta_mac_req_valid;
  input logic [2:0] sta_mac_req_chan;
  input logic [8:0] sta_mac_req_tag;
  input logic [10:0] sta_mac_req_len;
  input logic [4:0] sta_mac_req_mac_len;
  input logic [2:0] sta_mac_req_fresh_len;
  input logic [5:0] sta_mac_req_fresh_bits;
  input logic [NUM_CHAN-1:0] mac_req_room;
  input logic mac_res_valid;
  input logic [2:0] mac_res_chan;
  input logic [8:0] mac_res_tag;
  input logic mac_cand_valid;
  input logic [2:0] mac_cand_chan;
  input logic [8:0] mac_cand_tag;
  input logic mac_rd_req_valid;
  input logic mac_rd_req_ready;
  input logic [11:0] mac_rd_req_cell;
  input logic [5:0] mac_rd_req_tag;
  input logic buf_mac_rsp_valid;
  input logic [5:0] buf_mac_rsp_tag;
  input logic csr_key_valid;
  input logic mac_key_ready;
  input logic mac_key_done;
  input logic aes_in_valid;
  input logic [AES_TAG_W-1:0] aes_in_tag;
  input logic aes_out_valid;
  input logic [AES_TAG_W-1:0] aes_out_tag;
  input logic [1:0] op_s1;
  input logic [LANE_W-1:0] lane_s1;
  input logic [2:0] block_s1;
  input logic [NUM_LANE-1:0] calendar_ring;
  input logic [NUM_LANE-1:0] turn_ahead_ring;
  input logic alloc_a1;
  input logic chain_a1;
  input logic [NUM_LANE-1:0] source_match_a1;

  localparam OP_BLOCK = 2'd1;
  localparam REQ_SPAN = 8 * 512;

  // cycles since reset, modulo the calendar
  logic [LANE_W-1:0] cycle;
  // lanes whose block issued now is a continuation

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= '0;
    end else begin
      cycle <= (cycle == NUM_LANE - 1) ? '0 : cycle + 1'b1;
    end
  end

  logic continuation_s1;
  logic [6:0] continuation_pipe;

  assign continuation_s1 = (op_s1 == OP_BLOCK) && (block_s1 != 3'd0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      continuation_pipe <= '0;
    end else begin
      continuation_pipe <= {continuation_pipe[5:0], continuation_s1};
    end
  end

  // block results not yet taken by the next block of their lane
  logic chain_out;
  logic [LANE_W-1:0] out_lane;
  logic chain_taken;
  logic [NUM_LANE-1:0] chain_kept;

  assign chain_out = aes_out_valid && !aes_out_tag[LANE_W] && !aes_out_tag[LANE_W+1];
  assign out_lane = aes_out_tag[LANE_W-1:0];
  assign chain_taken = continuation_pipe[6];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_kept <= '0;
    end else begin
      if (chain_taken) begin
        chain_kept[aes_in_tag[LANE_W-1:0]] <= 1'b0;
      end
      if (chain_out && !(chain_taken && aes_in_tag[LANE_W-1:0] == out_lane)) begin
        chain_kept[out_lane] <= 1'b1;
      end
    end
  end

  // key loads issued over the last turn of the calendar
  logic load_issue;
  logic [NUM_LANE-1:0] load_history;

  assign load_issue = aes_in_valid && aes_in_tag[LANE_W+1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_history <= '0;
    end else begin
      load_history <= {load_history[NUM_LANE-2:0], load_issue};
    end
  end

  // Requests and candidates outstanding, by channel and tag. A replay can
  // share its tag with a request still in flight, so these are counts.
  logic [ 1:0] req_count [REQ_SPAN];
  logic [ 1:0] cand_count[REQ_SPAN];
  logic [11:0] req_key;
  logic [11:0] res_key;
  logic [11:0] cand_key;

  assign req_key  = {sta_mac_req_chan, sta_mac_req_tag};
  assign res_key  = {mac_res_chan, mac_res_tag};
  assign cand_key = {mac_cand_chan, mac_cand_tag};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < REQ_SPAN; index++) begin
        req_count[index]  <= '0;
        cand_count[index] <= '0;
      end
    end else begin
      if (sta_mac_req_valid) begin
        req_count[req_key] <= req_count[req_key] + 2'd1 - 2'(mac_res_valid && res_key == req_key);
      end
      if (mac_res_valid && !(sta_mac_req_valid && req_key == res_key)) begin
        req_count[res_key] <= req_count[res_key] - 2'd1;
      end
      if (mac_cand_valid) begin
        cand_count[cand_key] <= cand_count[cand_key] + 2'd1 - 2'(mac_res_valid && res_key == cand_key);
      end
      if (mac_res_valid && !(mac_cand_valid && cand_key == res_key)) begin
        cand_count[res_key] <= cand_count[res_key] - 2'd1;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // strobes known
  a_req_known :
  assert property (!$isunknown(sta_mac_req_valid))
  else $error("sta_mac_req_valid unknown");

  a_rsp_known :
  assert property (!$isunknown(buf_mac_rsp_valid))
  else $error("buf_mac_rsp_valid unknown");

  a_res_known :
  assert property (!$isunknown(mac_res_valid))
  else $error("mac_res_valid unknown");

  a_rd_known :
  assert property (!$isunknown(mac_rd_req_valid))
  else $error("mac_rd_req_valid unknown");

  a_key_known :
  assert property (!$isunknown({csr_key_valid, mac_key_ready, mac_key_done}))
  else $error("key command strobe unknown");

  // requester rules
  a_req_room :
  assert property (sta_mac_req_valid |-> mac_req_room[sta_mac_req_chan])
  else $error("request on channel %0d without room", $sampled(sta_mac_req_chan));

  a_req_chan :
  assert property (sta_mac_req_valid |-> sta_mac_req_chan < NUM_CHAN)
  else $error("request channel %0d", $sampled(sta_mac_req_chan));

  a_req_len :
  assert property (sta_mac_req_valid |-> sta_mac_req_len <= MAX_LEN)
  else $error("request length %0d above two cells", $sampled(sta_mac_req_len));

  a_req_profile :
  assert property (sta_mac_req_valid |-> sta_mac_req_mac_len inside {[3 : 16]} &&
                   sta_mac_req_fresh_len <= 4 && sta_mac_req_fresh_bits <= 8 * sta_mac_req_fresh_len)
  else $error("request profile out of range");

  // read port
  a_rd_stable :
  assert property (mac_rd_req_valid && !mac_rd_req_ready |=> mac_rd_req_valid && $stable(
      {mac_rd_req_cell, mac_rd_req_tag}
  ))
  else $error("read request changed before it was taken");

  a_rd_tag :
  assert property (mac_rd_req_valid |-> mac_rd_req_tag[5:1] < NUM_LANE)
  else $error("read tag %0d names no lane", $sampled(mac_rd_req_tag));

  a_rsp_tag :
  assert property (buf_mac_rsp_valid |-> buf_mac_rsp_tag[5:1] < NUM_LANE)
  else $error("response tag %0d names no lane", $sampled(buf_mac_rsp_tag));

  // calendar: a lane issues only in its own cycle
  a_calendar :
  assert property (aes_in_valid |-> aes_in_tag[LANE_W-1:0] == cycle)
  else
    $error(
        "lane %0d issued in cycle %0d of the calendar",
        $sampled(
            aes_in_tag[LANE_W-1:0]
        ),
        $sampled(
            cycle
        )
    );

  a_calendar_source :
  assert property (lane_s1 == ((cycle + 7) % NUM_LANE))
  else $error("slot pipeline out of step with the calendar");

  // rings in step with the binary count
  a_calendar_ring :
  assert property (calendar_ring == NUM_LANE'(1) << lane_s1)
  else $error("calendar ring %05h with the slot at lane %0d", $sampled(calendar_ring), $sampled(lane_s1));

  a_turn_ahead_ring :
  assert property (turn_ahead_ring == NUM_LANE'(1) << ((lane_s1 + 10) % NUM_LANE))
  else $error("turn ring %05h with the slot at lane %0d", $sampled(turn_ahead_ring), $sampled(lane_s1));

  // a key load never ends a lane's PDU
  a_load_tag :
  assert property (aes_in_valid |-> !(aes_in_tag[LANE_W+1] && aes_in_tag[LANE_W]))
  else $error("key load tagged as the last block of lane %0d", $sampled(aes_in_tag[LANE_W-1:0]));

  // A continuation block takes its lane's previous result, as it comes out
  // or kept since a turn in which the lane did not issue, and every such
  // result is taken.
  a_chain :
  assert property (continuation_pipe[6] |-> aes_in_valid &&
                   (chain_out && out_lane == aes_in_tag[LANE_W-1:0] || chain_kept[aes_in_tag[LANE_W-1:0]]))
  else
    $error(
        "continuation block of lane %0d without its chain value", $sampled(aes_in_tag[LANE_W-1:0])
    );

  a_chain_kept :
  assert property (chain_out |-> !chain_kept[out_lane])
  else $error("chain value of lane %0d lost under a newer one", $sampled(out_lane));

  a_chain_first :
  assert property (aes_in_valid && !aes_in_tag[LANE_W+1] && !continuation_pipe[6] |->
                   !chain_kept[aes_in_tag[LANE_W-1:0]])
  else $error("lane %0d starts a PDU with a chain value kept", $sampled(aes_in_tag[LANE_W-1:0]));

  // one key index and value are held, so a second load waits for the first
  a_load_alone :
  assert property (load_issue |-> load_history == '0)
  else $error("key load while another key load is in the cipher");

  // candidates: one per request, before or with its result
  a_req_count :
  assert property (sta_mac_req_valid |-> req_count[req_key] != 2'd3)
  else $error("more requests in flight for one tag than the checker counts");

  a_cand_known :
  assert property (!$isunknown(mac_cand_valid))
  else $error("mac_cand_valid unknown");

  a_cand_once :
  assert property (mac_cand_valid |-> cand_count[cand_key] < req_count[cand_key])
  else
    $error(
        "candidate for tag %0d of channel %0d without a request waiting for one",
        $sampled(
            mac_cand_tag
        ),
        $sampled(
            mac_cand_chan
        )
    );

  a_cand_before_result :
  assert property (mac_res_valid |-> cand_count[res_key] != 0 || (mac_cand_valid && cand_key == res_key))
  else
    $error(
        "result for tag %0d of channel %0d before its candidate",
        $sampled(
            mac_res_tag
        ),
        $sampled(
            mac_res_chan
        )
    );

  // A chained request finds exactly one busy lane of its channel holding
  // the older request it names.
  a_chain_source :
  assert property (alloc_a1 && chain_a1 |-> $onehot(source_match_a1))
  else $error("chained MAC request finds %0d source lanes", $countones($sampled(source_match_a1)));

  // key command
  a_key_one :
  assert property (mac_key_done |-> !mac_key_ready || $past(!mac_key_ready))
  else $error("key done without a command");

endmodule

bind cvy_mac cvy_mac_chk u_cvy_mac_chk (.*);
