module cvy_egr_eth_out_chk (
    clk,
    rst_n,
    tx_tdata,
    tx_tkeep,
    tx_tvalid,
    tx_tready,
    tx_tlast,
    tx_tuser,
    reset_beat,
    start,
    line_free,
    beat_valid,
    beat_first,
    cost_valid,
    src_valid,
    gain,
    credit,
    slot_valid,
    slot0_free,
    slot1_free
);

  `include "cvy_defs.vh"

  localparam GROUPS = BEAT_W / 16;

  input logic clk;
  input logic rst_n;
  input logic [BEAT_W-1:0] tx_tdata;
  input logic [KEEP_W-1:0] tx_tkeep;
  input logic tx_tvalid;
  input logic tx_tready;
  input logic tx_tlast;
  input logic tx_tuser;
  input logic reset_beat;
  input logic start;
  input logic line_free;
  input logic beat_valid;
  input logic beat_first;
  input logic cost_valid;
  input logic src_valid;
  input logic [5:0] gain;
  input logic signed [17:0] credit;
  input logic [1:0] slot_valid;
  input logic [GROUPS-1:0] slot0_free;
  input logic [GROUPS-1:0] slot1_free;

  // AXI4-Stream: no retraction, nothing changes while stalled
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) tx_tvalid && !tx_tready |=> tx_tvalid);

  a_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n) tx_tvalid && !tx_tready |=> $stable(
      tx_tdata
  ) && $stable(
      tx_tkeep
  ) && $stable(
      tx_tlast
  ) && $stable(
      tx_tuser
  ));

  // a reset held from time zero has had no edge yet, so the flops only clear
  // at the first clock edge; check from the second cycle of reset on
  reg reset_held;
  initial reset_held = 1'b0;
  always @(posedge clk) reset_held <= !rst_n;

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n && reset_held |-> !tx_tvalid);

  // keep: full beats, then a last beat filled from byte 0
  a_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n) tx_tvalid && !tx_tlast |-> tx_tkeep == 8'hff);

  a_keep_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_tvalid && tx_tlast |-> tx_tkeep != 8'h00 && ((tx_tkeep & (tx_tkeep + 8'h01)) == 8'h00));

  // the error flag marks only the one beat after reset
  logic user_sent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      user_sent <= 1'b0;
    end else if (tx_tvalid && tx_tready && tx_tuser) begin
      user_sent <= 1'b1;
    end
  end

  a_user_once :
  assert property (@(posedge clk) disable iff (!rst_n) tx_tvalid && tx_tuser |-> !user_sent);

  a_user_single_beat :
  assert property (@(posedge clk) disable iff (!rst_n) tx_tvalid && tx_tuser |-> tx_tlast);

  // a frame starts only on a free line and with its cost known
  a_start_paced :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> line_free && cost_valid);

  a_first_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && beat_first && !line_free && !reset_beat |-> !src_valid);

  // the free flags of the slot data follow the valid flags
  a_free_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot0_free == {GROUPS{!slot_valid[0]}} && slot1_free == {GROUPS{!slot_valid[1]}});

  // a free line never holds more than the last cycle's gain
  a_free_credit :
  assert property (@(posedge clk) disable iff (!rst_n) line_free |-> credit <= $signed({12'd0, $past(gain)}));

endmodule

bind cvy_egr_eth_out cvy_egr_eth_out_chk u_out_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tx_tdata(tx_tdata),
    .tx_tkeep(tx_tkeep),
    .tx_tvalid(tx_tvalid),
    .tx_tready(tx_tready),
    .tx_tlast(tx_tlast),
    .tx_tuser(tx_tuser),
    .reset_beat(reset_beat),
    .start(start),
    .line_free(line_free),
    .beat_valid(beat_valid),
    .beat_first(beat_first),
    .cost_valid(cost_valid),
    .src_valid(src_valid),
    .gain(gain),
    .credit(credit),
    .slot_valid(slot_valid),
    .slot0_free(slot0_free),
    .slot1_free(slot1_free)
);
