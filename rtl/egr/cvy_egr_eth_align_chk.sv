module cvy_egr_eth_align_chk (
    clk,
    rst_n,
    b_valid,
    flush_pending,
    b_push,
    b_end,
    window_empty,
    window_open,
    acc_busy,
    acc_clear,
    acc_high,
    beat_flush
);

  `include "cvy_defs.vh"

  localparam GROUP_W = 16;
  localparam WIN_GROUPS = 2 * BEAT_W / GROUP_W;
  localparam BEAT_GROUPS = BEAT_W / GROUP_W;

  input logic clk;
  input logic rst_n;
  input logic b_valid;
  input logic flush_pending;
  input logic b_push;
  input logic b_end;
  input logic [WIN_GROUPS-1:0] window_empty;
  input logic [WIN_GROUPS-1:0] window_open;
  input logic [BEAT_GROUPS-1:0] acc_busy;
  input logic [BEAT_GROUPS-1:0] acc_clear;
  input logic [BEAT_GROUPS-1:0] acc_high;
  input logic [BEAT_GROUPS:0] beat_flush;

  // copies match their sources
  a_window_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_empty == {WIN_GROUPS{!b_valid}} && window_open == {WIN_GROUPS{!flush_pending}});

  a_acc_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_busy == {BEAT_GROUPS{flush_pending || b_valid}} &&
      acc_clear == {BEAT_GROUPS{flush_pending || b_end}} && acc_high == {BEAT_GROUPS{b_push}});

  a_beat_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_flush == {(BEAT_GROUPS + 1) {flush_pending}});

endmodule

bind cvy_egr_eth_align cvy_egr_eth_align_chk u_align_chk (
    .clk(clk),
    .rst_n(rst_n),
    .b_valid(b_valid),
    .flush_pending(flush_pending),
    .b_push(b_push),
    .b_end(b_end),
    .window_empty(window_empty),
    .window_open(window_open),
    .acc_busy(acc_busy),
    .acc_clear(acc_clear),
    .acc_high(acc_high),
    .beat_flush(beat_flush)
);
