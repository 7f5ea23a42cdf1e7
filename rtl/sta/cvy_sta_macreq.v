module cvy_sta_macreq (
    clk,
    rst_n,
    front_valid,
    front_take,
    front_replay,
    front_entry,
    front_fields,
    front_ref,
    front_chain,
    front_prev,
    replay_valid,
    replay_chan,
    replay_entry,
    replay_ref,
    replay_fields,
    mac_req_room,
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
    sent_fields
);

  `include "cvy_defs.vh"

  localparam FIELDS_W = CELL_IDX_W + LEN_W + MAC_LEN_W + FRESH_LEN_W + FRESH_BITS_W + WINDOW_W +
      KEY_IDX_W + DATA_ID_W;

  input wire clk;
  input wire rst_n;
  input wire [NUM_CHAN-1:0] front_valid;
  output wire [NUM_CHAN-1:0] front_take;
  input wire [NUM_CHAN-1:0] front_replay;
  input wire [NUM_CHAN*ROQ_IDX_W-1:0] front_entry;
  input wire [NUM_CHAN*FIELDS_W-1:0] front_fields;
  input wire [NUM_CHAN*FRESH_W-1:0] front_ref;
  input wire [NUM_CHAN-1:0] front_chain;
  input wire [NUM_CHAN*ROQ_IDX_W-1:0] front_prev;
  input wire replay_valid;
  input wire [CHAN_W-1:0] replay_chan;
  input wire [ROQ_IDX_W-1:0] replay_entry;
  input wire [FRESH_W-1:0] replay_ref;
  input wire [FIELDS_W-1:0] replay_fields;
  input wire [NUM_CHAN-1:0] mac_req_room;
  output reg sta_mac_req_valid;
  output reg [CHAN_W-1:0] sta_mac_req_chan;
  output wire [TAG_W-1:0] sta_mac_req_tag;
  output reg sta_mac_req_replay;
  output wire [CELL_IDX_W-1:0] sta_mac_req_handle;
  output wire [LEN_W-1:0] sta_mac_req_len;
  output wire [MAC_LEN_W-1:0] sta_mac_req_mac_len;
  output wire [FRESH_LEN_W-1:0] sta_mac_req_fresh_len;
  output wire [FRESH_BITS_W-1:0] sta_mac_req_fresh_bits;
  output wire [WINDOW_W-1:0] sta_mac_req_window;
  output wire [KEY_IDX_W-1:0] sta_mac_req_key_idx;
  output wire [DATA_ID_W-1:0] sta_mac_req_data_id;
  output reg [FRESH_W-1:0] sta_mac_req_ref;
  output reg sta_mac_req_chain;
  output reg [ROQ_IDX_W-1:0] sta_mac_req_prev;
  output reg [FIELDS_W-1:0] sent_fields;

  integer chan;

  // replays waiting for a lane, at most one per channel
  reg [NUM_CHAN-1:0] slot_valid;
  reg [ROQ_IDX_W-1:0] slot_entry[0:NUM_CHAN-1];
  reg [FRESH_W-1:0] slot_ref[0:NUM_CHAN-1];
  reg [FIELDS_W-1:0] slot_fields[0:NUM_CHAN-1];

  reg [ROQ_IDX_W-1:0] out_entry;
  wire [NUM_CHAN-1:0] open_chan;
  wire [NUM_CHAN-1:0] slot_ready;
  wire [NUM_CHAN-1:0] slot_pick;
  wire [NUM_CHAN-1:0] front_ready;
  wire [NUM_CHAN-1:0] front_pick;
  wire [NUM_CHAN-1:0] pick;
  reg pick_replay;
  reg [CHAN_W-1:0] pick_chan;
  reg [ROQ_IDX_W-1:0] pick_entry;
  reg [FRESH_W-1:0] pick_ref;
  reg [FIELDS_W-1:0] pick_fields;
  reg pick_chain;
  reg [ROQ_IDX_W-1:0] pick_prev;

  // Room is a lane count that the request sent in this cycle has not yet
  // reduced, so a channel sent to in this cycle is skipped for one cycle.
  genvar open_index;
  generate
    for (open_index = 0; open_index < NUM_CHAN; open_index = open_index + 1) begin : g_open
      localparam [CHAN_W-1:0] CHAN_ID = open_index;
      assign open_chan[open_index] = mac_req_room[open_index] &&
          !(sta_mac_req_valid && (sta_mac_req_chan == CHAN_ID));
    end
  endgenerate

  // replays first, by channel, then new requests in turn
  assign slot_ready  = slot_valid & open_chan;
  assign slot_pick   = slot_ready & (~slot_ready + 1'b1);
  assign front_ready = front_valid & open_chan;

  cvy_sta_rr #(
      .N(NUM_CHAN)
  ) u_rr (
      .clk(clk),
      .rst_n(rst_n),
      .req(front_ready),
      .advance(!(|slot_ready)),
      .grant(front_pick)
  );

  assign pick = (|slot_ready) ? slot_pick : front_pick;
  assign front_take = (|slot_ready) ? {NUM_CHAN{1'b0}} : front_pick;

  always @(*) begin
    pick_replay = (|slot_ready) || (|(front_pick & front_replay));
    pick_chan = {CHAN_W{1'b0}};
    pick_entry = {ROQ_IDX_W{1'b0}};
    pick_ref = {FRESH_W{1'b0}};
    pick_fields = {FIELDS_W{1'b0}};
    pick_chain = 1'b0;
    pick_prev = {ROQ_IDX_W{1'b0}};
    for (chan = 0; chan < NUM_CHAN; chan = chan + 1) begin
      if (pick[chan]) begin
        pick_chan = chan[CHAN_W-1:0];
        if (|slot_ready) begin
          pick_entry  = slot_entry[chan];
          pick_ref    = slot_ref[chan];
          pick_fields = slot_fields[chan];
        end else begin
          pick_entry  = front_entry[chan*ROQ_IDX_W+:ROQ_IDX_W];
          pick_ref    = front_ref[chan*FRESH_W+:FRESH_W];
          pick_fields = front_fields[chan*FIELDS_W+:FIELDS_W];
          pick_chain  = front_chain[chan];
          pick_prev   = front_prev[chan*ROQ_IDX_W+:ROQ_IDX_W];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid <= {NUM_CHAN{1'b0}};
    end else begin
      for (chan = 0; chan < NUM_CHAN; chan = chan + 1) begin
        if (slot_pick[chan]) begin
          slot_valid[chan] <= 1'b0;
        end
        if (replay_valid && (replay_chan == chan[CHAN_W-1:0])) begin
          slot_valid[chan] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (chan = 0; chan < NUM_CHAN; chan = chan + 1) begin
      if (replay_valid && (replay_chan == chan[CHAN_W-1:0])) begin
        slot_entry[chan]  <= replay_entry;
        slot_ref[chan]    <= replay_ref;
        slot_fields[chan] <= replay_fields;
      end
    end
  end

  // request port
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sta_mac_req_valid <= 1'b0;
    end else begin
      sta_mac_req_valid <= |pick;
    end
  end

  always @(posedge clk) begin
    sta_mac_req_chan <= pick_chan;
    sta_mac_req_replay <= pick_replay;
    out_entry <= pick_entry;
    sta_mac_req_ref <= pick_ref;
    sta_mac_req_chain <= pick_chain;
    sta_mac_req_prev <= pick_prev;
    sent_fields <= pick_fields;
  end

  assign sta_mac_req_tag = {sta_mac_req_chan, out_entry};
  assign {
    sta_mac_req_handle,
    sta_mac_req_len,
    sta_mac_req_mac_len,
    sta_mac_req_fresh_len,
    sta_mac_req_fresh_bits,
    sta_mac_req_window,
    sta_mac_req_key_idx,
    sta_mac_req_data_id
  } = sent_fields;

endmodule
