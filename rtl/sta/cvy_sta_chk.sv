module cvy_sta_chk (
    clk,
    rst_n,
    sta_init_done,
    ing_key_valid,
    sta_room,
    sta_lk_valid,
    lkp_lk_ready,
    sta_lk_key,
    sta_lk_tag,
    lkp_rsp_valid,
    lkp_rsp_tag,
    csr_st_valid,
    sta_st_ready,
    csr_st_op,
    csr_st_index,
    csr_st_fresh,
    csr_st_rate_time,
    sta_st_done,
    sta_ref_valid,
    sta_ref_count,
    sta_out_valid,
    sta_out_dest,
    sta_out_entry,
    sta_ev_valid,
    sta_ev_accept,
    sta_ev_reason,
    cmt_grant,
    head_entry,
    head_end_idx,
    rd_en,
    rd_entry,
    rd_end_idx,
    sta_mac_req_valid,
    sta_mac_req_chan,
    sta_mac_req_tag,
    sta_mac_req_replay,
    sta_mac_req_chain,
    sta_mac_req_prev,
    mac_req_room,
    mac_res_valid,
    mac_res_chan,
    mac_res_tag,
    mac_res_replay,
    mac_res_reason,
    mac_cand_valid,
    mac_cand_chan,
    mac_cand_tag,
    replay_valid,
    replay_chan,
    retire_valid,
    retire_chan,
    retire_entry
);

  `include "cvy_defs.vh"

  // commit grant to outcome ports
  localparam COMMIT_LATENCY = 8;

  input wire clk;
  input wire rst_n;
  input wire sta_init_done;
  input wire [NUM_CHAN-1:0] ing_key_valid;
  input wire [NUM_CHAN-1:0] sta_room;
  input wire sta_lk_valid;
  input wire lkp_lk_ready;
  input wire [KEY_W-1:0] sta_lk_key;
  input wire [TAG_W-1:0] sta_lk_tag;
  input wire lkp_rsp_valid;
  input wire [TAG_W-1:0] lkp_rsp_tag;
  input wire csr_st_valid;
  input wire sta_st_ready;
  input wire [ST_OP_W-1:0] csr_st_op;
  input wire [STATE_IDX_W-1:0] csr_st_index;
  input wire [FRESH_W-1:0] csr_st_fresh;
  input wire [RATE_TIME_W-1:0] csr_st_rate_time;
  input wire sta_st_done;
  input wire sta_ref_valid;
  input wire [PORT_W-1:0] sta_ref_count;
  input wire sta_out_valid;
  input wire [NUM_PORT-1:0] sta_out_dest;
  input wire [ENQ_W-1:0] sta_out_entry;
  input wire sta_ev_valid;
  input wire sta_ev_accept;
  input wire [REASON_W-1:0] sta_ev_reason;
  input wire [NUM_CHAN-1:0] cmt_grant;
  input wire [NUM_CHAN*ROQ_IDX_W-1:0] head_entry;
  input wire [NUM_CHAN*ROQ_IDX_W-1:0] head_end_idx;
  input wire [NUM_CHAN-1:0] rd_en;
  input wire [NUM_CHAN*ROQ_IDX_W-1:0] rd_entry;
  input wire [NUM_CHAN*ROQ_IDX_W-1:0] rd_end_idx;
  input wire sta_mac_req_valid;
  input wire [CHAN_W-1:0] sta_mac_req_chan;
  input wire [TAG_W-1:0] sta_mac_req_tag;
  input wire sta_mac_req_replay;
  input wire sta_mac_req_chain;
  input wire [ROQ_IDX_W-1:0] sta_mac_req_prev;
  input wire [NUM_CHAN-1:0] mac_req_room;
  input wire mac_res_valid;
  input wire [CHAN_W-1:0] mac_res_chan;
  input wire [TAG_W-1:0] mac_res_tag;
  input wire mac_res_replay;
  input wire [REASON_W-1:0] mac_res_reason;
  input wire mac_cand_valid;
  input wire [CHAN_W-1:0] mac_cand_chan;
  input wire [TAG_W-1:0] mac_cand_tag;
  input wire replay_valid;
  input wire [CHAN_W-1:0] replay_chan;
  input wire retire_valid;
  input wire [CHAN_W-1:0] retire_chan;
  input wire [ROQ_IDX_W-1:0] retire_entry;

  // Per-channel counts of keys, lookups sent, grants and outcomes. A replay
  // sends the channel's grants back to its oldest entry without an outcome.
  int unsigned keys[NUM_CHAN];
  int unsigned looked[NUM_CHAN];
  int unsigned committed[NUM_CHAN];
  int unsigned retired[NUM_CHAN];
  logic [TAG_W-1:0] outstanding[$];

  // grants in flight, by age, and whether a replay cancelled them
  logic [COMMIT_LATENCY-1:0] flight_valid;
  logic [CHAN_W-1:0] flight_chan[COMMIT_LATENCY];
  logic [COMMIT_LATENCY-1:0] flight_cancel;

  // MAC requests without a result, by tag, with their replay bit
  logic [(1<<TAG_W)-1:0] mac_open;
  logic [(1<<TAG_W)-1:0] mac_open_replay;

  // tags that may be requested again: those of a channel with a replay or a
  // failed MAC since their last request, because a drop never sends a PDU
  // back for a new MAC
  logic [(1<<TAG_W)-1:0] again_ok;
  // candidates in by the previous cycle, and by the one before it
  logic [(1<<TAG_W)-1:0] cand_in;
  logic [(1<<TAG_W)-1:0] cand_old;
  logic replay_d1;
  logic [CHAN_W-1:0] replay_chan_d1;
  logic fail_d1;
  logic [CHAN_W-1:0] fail_chan_d1;

  function automatic int unsigned depth_of(int chan);
    return (chan == CHAN_CAN) ? ROQ_CAN_DEPTH : ROQ_ETH_DEPTH;
  endfunction

  wire lk_fire = sta_lk_valid && lkp_lk_ready;
  wire [CHAN_W-1:0] lk_chan = sta_lk_tag[TAG_W-1:ROQ_IDX_W];
  wire [ROQ_IDX_W-1:0] lk_entry = sta_lk_tag[ROQ_IDX_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int chan = 0; chan < NUM_CHAN; chan++) begin
        keys[chan] <= 0;
        looked[chan] <= 0;
        committed[chan] <= 0;
        retired[chan] <= 0;
      end
      outstanding.delete();
      flight_valid <= '0;
      flight_cancel <= '0;
      mac_open <= '0;
      mac_open_replay <= '0;
      again_ok <= '0;
      cand_in <= '0;
      cand_old <= '0;
      replay_d1 <= 1'b0;
      replay_chan_d1 <= '0;
      fail_d1 <= 1'b0;
      fail_chan_d1 <= '0;
    end else begin
      for (int chan = 0; chan < NUM_CHAN; chan++) begin
        if (ing_key_valid[chan]) begin
          keys[chan] <= keys[chan] + 1;
        end
        if (cmt_grant[chan]) begin
          a_commit_order :
          assert (int'(head_entry[chan*ROQ_IDX_W+:ROQ_IDX_W]) == committed[chan] % depth_of(chan))
          else
            $error(
                "channel %0d commits entry %0d, expected %0d",
                chan,
                head_entry[chan*ROQ_IDX_W+:ROQ_IDX_W],
                committed[chan] % depth_of(
                    chan
                )
            );
          a_commit_allocated :
          assert (committed[chan] < keys[chan])
          else $error("channel %0d commits an entry that was never allocated", chan);
          a_commit_no_mac_open :
          assert (!mac_open[{chan[CHAN_W-1:0], head_entry[chan*ROQ_IDX_W+:ROQ_IDX_W]}])
          else
            $error(
                "channel %0d commits entry %0d with a MAC request open",
                chan,
                head_entry[chan*ROQ_IDX_W+:ROQ_IDX_W]
            );
          committed[chan] <= committed[chan] + 1;
        end
        if (retire_valid && (int'(retire_chan) == chan)) begin
          retired[chan] <= retired[chan] + 1;
        end
        if (replay_valid && (int'(replay_chan) == chan)) begin
          committed[chan] <= retired[chan];
        end
      end

      // every grant gives an outcome unless a replay of its channel cancelled it
      if (flight_valid[COMMIT_LATENCY-1]) begin
        a_commit_outcome :
        assert (sta_ev_valid == !flight_cancel[COMMIT_LATENCY-1])
        else
          $error(
              "commit on channel %0d: outcome %0d, cancelled %0d",
              flight_chan[COMMIT_LATENCY-1],
              sta_ev_valid,
              flight_cancel[COMMIT_LATENCY-1]
          );
      end
      for (int age = COMMIT_LATENCY - 1; age > 0; age--) begin
        flight_valid[age] <= flight_valid[age-1];
        flight_chan[age] <= flight_chan[age-1];
        flight_cancel[age] <= flight_cancel[age-1] ||
            (replay_valid && (flight_chan[age-1] == replay_chan));
      end
      flight_valid[0]  <= |cmt_grant;
      flight_chan[0]   <= CHAN_W'($clog2(cmt_grant));
      flight_cancel[0] <= replay_valid && (CHAN_W'($clog2(cmt_grant)) == replay_chan);

      // MAC handshakes
      if (mac_res_valid) begin
        a_mac_result_open :
        assert (mac_open[mac_res_tag] && (mac_res_tag[TAG_W-1:ROQ_IDX_W] == mac_res_chan))
        else $error("MAC result for tag %h without a request", mac_res_tag);
        a_mac_result_replay :
        assert (mac_res_replay == mac_open_replay[mac_res_tag])
        else $error("MAC result for tag %h with the wrong replay bit", mac_res_tag);
      end
      if (mac_cand_valid) begin
        a_mac_cand_open :
        assert (mac_open[mac_cand_tag] && (mac_cand_tag[TAG_W-1:ROQ_IDX_W] == mac_cand_chan))
        else $error("MAC candidate for tag %h without a request", mac_cand_tag);
      end
      if (sta_mac_req_valid) begin
        a_mac_one_open :
        assert (!mac_open[sta_mac_req_tag])
        else $error("second MAC request for tag %h", sta_mac_req_tag);
        a_mac_again_after_replay :
        assert (!sta_mac_req_replay || again_ok[sta_mac_req_tag])
        else
          $error(
              "MAC request for tag %h repeated without a replay of its channel", sta_mac_req_tag
          );
      end
      // A chained request names an open request of its channel whose
      // candidate had not come before the cycle the request was picked in,
      // so the source is still in a lane of the MAC unit.
      if (sta_mac_req_valid && sta_mac_req_chain) begin
        a_mac_chain_open :
        assert (mac_open[{sta_mac_req_chan, sta_mac_req_prev}] &&
                (sta_mac_req_prev != sta_mac_req_tag[ROQ_IDX_W-1:0]))
        else
          $error(
              "MAC request for tag %h chained to entry %0d without an open request",
              sta_mac_req_tag,
              sta_mac_req_prev
          );
        a_mac_chain_early :
        assert (!cand_old[{sta_mac_req_chan, sta_mac_req_prev}])
        else
          $error(
              "MAC request for tag %h chained to entry %0d, whose candidate came two cycles before",
              sta_mac_req_tag,
              sta_mac_req_prev
          );
      end
      cand_old <= cand_in;
      if (mac_cand_valid) begin
        cand_in[mac_cand_tag] <= 1'b1;
      end
      if (sta_mac_req_valid) begin
        cand_in[sta_mac_req_tag]  <= 1'b0;
        cand_old[sta_mac_req_tag] <= 1'b0;
      end

      if (retire_valid) begin
        a_outcome_no_mac_open :
        assert (!mac_open[{retire_chan, retire_entry}])
        else
          $error(
              "outcome of channel %0d entry %0d with a MAC request open", retire_chan, retire_entry
          );
      end
      if (mac_res_valid) begin
        mac_open[mac_res_tag] <= 1'b0;
      end
      if (sta_mac_req_valid) begin
        mac_open[sta_mac_req_tag] <= 1'b1;
        mac_open_replay[sta_mac_req_tag] <= sta_mac_req_replay;
      end

      // A request taken in the cycle of a replay leaves a cycle later, so the
      // replay also counts one cycle late.
      if (sta_mac_req_valid) begin
        again_ok[sta_mac_req_tag] <= 1'b0;
      end
      if (replay_valid) begin
        again_ok[{replay_chan, ROQ_IDX_W'(0)}+:(1<<ROQ_IDX_W)] <= '1;
      end
      if (replay_d1) begin
        again_ok[{replay_chan_d1, ROQ_IDX_W'(0)}+:(1<<ROQ_IDX_W)] <= '1;
      end
      if (fail_d1) begin
        again_ok[{fail_chan_d1, ROQ_IDX_W'(0)}+:(1<<ROQ_IDX_W)] <= '1;
      end
      replay_d1 <= replay_valid;
      replay_chan_d1 <= replay_chan;
      fail_d1 <= mac_res_valid && (mac_res_reason == RSN_MAC);
      fail_chan_d1 <= mac_res_chan;

      if (lk_fire) begin
        a_lookup_known_channel :
        assert (lk_chan < NUM_CHAN)
        else $error("lookup tag names channel %0d", lk_chan);
        if (lk_chan < NUM_CHAN) begin
          a_lookup_order :
          assert (int'(lk_entry) == looked[lk_chan] % depth_of(int'(lk_chan)))
          else
            $error(
                "channel %0d looks up entry %0d, expected %0d",
                lk_chan,
                lk_entry,
                looked[lk_chan] % depth_of(
                    int'(lk_chan)
                )
            );
          a_lookup_allocated :
          assert (looked[lk_chan] < keys[lk_chan])
          else $error("channel %0d looks up an entry that was never allocated", lk_chan);
          looked[lk_chan] <= looked[lk_chan] + 1;
        end
      end

      // results come back in request order
      if (lkp_rsp_valid) begin
        a_result_expected :
        assert (outstanding.size() > 0)
        else $error("lookup result without a request");
        if (outstanding.size() > 0) begin
          a_result_order :
          assert (lkp_rsp_tag == outstanding[0])
          else $error("lookup result tag %h, expected %h", lkp_rsp_tag, outstanding[0]);
          void'(outstanding.pop_front());
        end
      end
      if (lk_fire) begin
        outstanding.push_back(sta_lk_tag);
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // handshakes
  a_lk_hold :
  assert property (sta_lk_valid && !lkp_lk_ready |=> sta_lk_valid && $stable(
      sta_lk_key
  ) && $stable(
      sta_lk_tag
  ))
  else $error("lookup request dropped or changed while stalled");

  a_st_hold :
  assert property (csr_st_valid && !sta_st_ready |=> csr_st_valid && $stable(
      csr_st_op
  ) && $stable(
      csr_st_index
  ) && $stable(
      csr_st_fresh
  ) && $stable(
      csr_st_rate_time
  ))
  else $error("state command dropped or changed while stalled");

  a_key_with_room :
  assert property (ing_key_valid == (ing_key_valid & sta_room))
  else $error("key sent without room");

  a_no_traffic_before_init :
  assert property (!sta_init_done |-> !sta_lk_valid && !sta_ev_valid && !sta_st_ready &&
                   (sta_room == {NUM_CHAN{1'b0}}));

  a_single_commit :
  assert property ($onehot0(cmt_grant));

  a_command_slot :
  assert property (csr_st_valid && sta_st_ready |-> cmt_grant == {NUM_CHAN{1'b0}});

  // queue reads at the head granted a cycle before
  for (genvar chan = 0; chan < NUM_CHAN; chan++) begin : g_read
    a_read_granted :
    assert property (rd_en[chan] |-> $past(cmt_grant[chan]) &&
                     rd_entry[chan*ROQ_IDX_W+:ROQ_IDX_W] ==
                     $past(head_entry[chan*ROQ_IDX_W+:ROQ_IDX_W]) &&
                     rd_end_idx[chan*ROQ_IDX_W+:ROQ_IDX_W] ==
                     $past(head_end_idx[chan*ROQ_IDX_W+:ROQ_IDX_W]))
    else $error("channel %0d reads entry %0d, end %0d, not its last granted head", chan,
                $sampled(rd_entry[chan*ROQ_IDX_W+:ROQ_IDX_W]),
                $sampled(rd_end_idx[chan*ROQ_IDX_W+:ROQ_IDX_W]));
  end

  // one outcome per commit, one done per command
  a_outcome_commit :
  assert property (sta_ev_valid |-> $past(|cmt_grant, COMMIT_LATENCY))
  else $error("outcome without commit");

  a_command_done :
  assert property (csr_st_valid && sta_st_ready |-> ##COMMIT_LATENCY sta_st_done);

  // outcomes of a channel in allocation order, none without a key
  a_outcome_order :
  assert property (retire_valid |-> retire_chan < NUM_CHAN &&
                   int'(retire_entry) == retired[retire_chan] % depth_of(int'(retire_chan)))
  else $error("channel %0d gives the outcome of entry %0d", $sampled(retire_chan),
              $sampled(retire_entry));

  a_outcome_allocated :
  assert property (retire_valid |-> retired[retire_chan] < keys[retire_chan]);

  a_done_command :
  assert property (sta_st_done |-> $past(csr_st_valid && sta_st_ready, COMMIT_LATENCY));

  // outcome port consistency
  a_out_accepted :
  assert property (sta_out_valid == (sta_ev_valid && sta_ev_accept));

  a_accept_reason :
  assert property (sta_ev_valid |-> sta_ev_accept == (sta_ev_reason == RSN_NONE));

  a_out_dest :
  assert property (sta_out_valid |-> sta_out_dest != {NUM_PORT{1'b0}});

  a_ref_with_outcome :
  assert property (sta_ref_valid |-> sta_ev_valid);

  a_ref_count :
  assert property (sta_ref_valid |-> sta_ref_count == (sta_ev_accept ? $countones(
      sta_out_dest
  ) : 0))
  else $error("reference count %0d does not match the destinations", $sampled(sta_ref_count));

  a_mac_room :
  assert property (sta_mac_req_valid |-> mac_req_room[sta_mac_req_chan])
  else $error("MAC request on channel %0d without room", $sampled(sta_mac_req_chan));

  a_mac_tag :
  assert property (sta_mac_req_valid |-> sta_mac_req_tag[TAG_W-1:ROQ_IDX_W] == sta_mac_req_chan &&
                   sta_mac_req_chan < NUM_CHAN);

  a_kind_dest :
  assert property (sta_out_valid && (sta_out_entry[ENQ_KIND_BIT] == KIND_ETH) |->
                   sta_out_dest[NUM_CAN-1:0] == {NUM_CAN{1'b0}})
  else $error("ethernet frame sent to a CAN bus");

endmodule

bind cvy_sta cvy_sta_chk u_cvy_sta_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sta_init_done(sta_init_done),
    .ing_key_valid(ing_key_valid),
    .sta_room(sta_room),
    .sta_lk_valid(sta_lk_valid),
    .lkp_lk_ready(lkp_lk_ready),
    .sta_lk_key(sta_lk_key),
    .sta_lk_tag(sta_lk_tag),
    .lkp_rsp_valid(lkp_rsp_valid),
    .lkp_rsp_tag(lkp_rsp_tag),
    .csr_st_valid(csr_st_valid),
    .sta_st_ready(sta_st_ready),
    .csr_st_op(csr_st_op),
    .csr_st_index(csr_st_index),
    .csr_st_fresh(csr_st_fresh),
    .csr_st_rate_time(csr_st_rate_time),
    .sta_st_done(sta_st_done),
    .sta_ref_valid(sta_ref_valid),
    .sta_ref_count(sta_ref_count),
    .sta_out_valid(sta_out_valid),
    .sta_out_dest(sta_out_dest),
    .sta_out_entry(sta_out_entry),
    .sta_ev_valid(sta_ev_valid),
    .sta_ev_accept(sta_ev_accept),
    .sta_ev_reason(sta_ev_reason),
    .cmt_grant(cmt_grant),
    .head_entry(head_entry),
    .head_end_idx(head_end_idx),
    .rd_en(rd_en),
    .rd_entry(rd_entry),
    .rd_end_idx(rd_end_idx),
    .sta_mac_req_valid(sta_mac_req_valid),
    .sta_mac_req_chan(sta_mac_req_chan),
    .sta_mac_req_tag(sta_mac_req_tag),
    .sta_mac_req_replay(sta_mac_req_replay),
    .sta_mac_req_chain(sta_mac_req_chain),
    .sta_mac_req_prev(sta_mac_req_prev),
    .mac_req_room(mac_req_room),
    .mac_res_valid(mac_res_valid),
    .mac_res_chan(mac_res_chan),
    .mac_res_tag(mac_res_tag),
    .mac_res_replay(mac_res_replay),
    .mac_res_reason(mac_res_reason),
    .mac_cand_valid(mac_cand_valid),
    .mac_cand_chan(mac_cand_chan),
    .mac_cand_tag(mac_cand_tag),
    .replay_valid(replay_valid),
    .replay_chan(replay_chan),
    .retire_valid(retire_valid),
    .retire_chan(retire_chan),
    .retire_entry(retire_entry)
);
