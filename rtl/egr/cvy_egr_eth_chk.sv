module cvy_egr_eth_chk #(
    parameter BEAT_DEPTH = 8
) (
    clk,
    rst_n,
    enq_valid_s1,
    enq_handle,
    ref_dec_valid,
    ref_dec_handle,
    sent_valid,
    drop_valid,
    beat_count,
    beat_stop
);

  `include "cvy_defs.vh"

  localparam BEAT_CNT_W = $clog2(BEAT_DEPTH) + 1;
  localparam [BEAT_CNT_W-1:0] BEAT_STOP = BEAT_DEPTH - 1;

  input logic clk;
  input logic rst_n;
  input logic enq_valid_s1;
  input logic [CELL_IDX_W-1:0] enq_handle;
  input logic ref_dec_valid;
  input logic [CELL_IDX_W-1:0] ref_dec_handle;
  input logic sent_valid;
  input logic drop_valid;
  input logic [BEAT_CNT_W-1:0] beat_count;
  input logic beat_stop;

  // handles this port still owes a decrement
  logic [NUM_CELL-1:0] owed;
  logic dec_hs;

  assign dec_hs = ref_dec_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed <= '0;
    end else begin
      if (dec_hs) begin
        owed[ref_dec_handle] <= 1'b0;
      end
      if (enq_valid_s1) begin
        owed[enq_handle] <= 1'b1;
      end
    end
  end

  a_enq_once :
  assert property (@(posedge clk) disable iff (!rst_n) enq_valid_s1 |-> !owed[enq_handle]);

  a_dec_once :
  assert property (@(posedge clk) disable iff (!rst_n) dec_hs |-> owed[ref_dec_handle]);

  a_not_both :
  assert property (@(posedge clk) disable iff (!rst_n)
      enq_valid_s1 && dec_hs |-> enq_handle != ref_dec_handle);

  // the registered stop flag follows the beat FIFO's fill count
  a_beat_stop :
  assert property (@(posedge clk) disable iff (!rst_n) beat_stop == (beat_count >= BEAT_STOP));

  a_known_outputs :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {ref_dec_valid, sent_valid, drop_valid}
  ));

endmodule

bind cvy_egr_eth cvy_egr_eth_chk #(
    .BEAT_DEPTH(BEAT_DEPTH)
) u_eth_chk (
    .clk(clk),
    .rst_n(rst_n),
    .enq_valid_s1(enq_valid_s1),
    .enq_handle(enq_handle),
    .ref_dec_valid(ref_dec_valid),
    .ref_dec_handle(ref_dec_handle),
    .sent_valid(sent_valid),
    .drop_valid(drop_valid),
    .beat_count(beat_count),
    .beat_stop(beat_stop)
);
