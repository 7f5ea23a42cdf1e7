module cvy_egr_eth_dec (
    clk,
    rst_n,
    drop_push,
    drop_handle,
    walk_valid,
    walk_ready,
    walk_handle,
    sent,
    ndec_valid,
    ndec_data,
    ndec_pop,
    hnd_valid,
    hnd_data,
    hnd_pop,
    ref_dec_valid,
    ref_dec_handle,
    drop_valid
);

  `include "cvy_defs.vh"

  parameter DROP_DEPTH = 16;

  localparam COUNT_W = 6;
  localparam SENT_W = 6;
  localparam DROP_CNT_W = $clog2(DROP_DEPTH) + 1;

  input wire clk;
  input wire rst_n;
  input wire drop_push;
  input wire [CELL_IDX_W-1:0] drop_handle;
  input wire walk_valid;
  output wire walk_ready;
  input wire [CELL_IDX_W-1:0] walk_handle;
  input wire sent;
  input wire ndec_valid;
  input wire [COUNT_W-1:0] ndec_data;
  output wire ndec_pop;
  input wire hnd_valid;
  input wire [CELL_IDX_W-1:0] hnd_data;
  output wire hnd_pop;
  output reg ref_dec_valid;
  output reg [CELL_IDX_W-1:0] ref_dec_handle;
  output reg drop_valid;

  reg [SENT_W-1:0] sent_count;
  reg [COUNT_W-1:0] issued;

  wire drop_head_valid;
  wire [CELL_IDX_W-1:0] drop_head;
  wire [DROP_CNT_W-1:0] drop_count;
  wire unused_drop_full;
  wire take_drop;
  wire take_walk;
  wire take_sent;
  wire frame_done;

  // The pending table takes one decrement in every cycle and drops go first,
  // so this queue holds at most the drops of the fifo's read latency.
  cvy_egr_eth_fifo #(
      .DEPTH(DROP_DEPTH),
      .WIDTH(CELL_IDX_W)
  ) u_drop_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(drop_push),
      .push_data(drop_handle),
      .pop(take_drop),
      .head_valid(drop_head_valid),
      .head_data(drop_head),
      .count(drop_count),
      .full(unused_drop_full)
  );

  assign take_drop = drop_head_valid;
  assign take_walk = !drop_head_valid && walk_valid;
  assign take_sent = !drop_head_valid && !walk_valid &&
      (sent_count != {SENT_W{1'b0}}) && ndec_valid && hnd_valid;
  assign frame_done = take_sent && ((issued + 1'b1) == ndec_data);

  assign walk_ready = take_walk;
  assign hnd_pop = take_sent;
  assign ndec_pop = frame_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_count <= {SENT_W{1'b0}};
      issued <= {COUNT_W{1'b0}};
      ref_dec_valid <= 1'b0;
      ref_dec_handle <= {CELL_IDX_W{1'b0}};
      drop_valid <= 1'b0;
    end else begin
      sent_count <= sent_count + {{(SENT_W - 1) {1'b0}}, sent} -
          {{(SENT_W - 1) {1'b0}}, frame_done};
      if (frame_done) begin
        issued <= {COUNT_W{1'b0}};
      end else if (take_sent) begin
        issued <= issued + 1'b1;
      end

      if (take_drop) begin
        ref_dec_valid  <= 1'b1;
        ref_dec_handle <= drop_head;
      end else if (take_walk) begin
        ref_dec_valid  <= 1'b1;
        ref_dec_handle <= walk_handle;
      end else if (take_sent) begin
        ref_dec_valid  <= 1'b1;
        ref_dec_handle <= hnd_data;
      end else begin
        ref_dec_valid <= 1'b0;
      end

      drop_valid <= take_drop || take_walk;
    end
  end

endmodule
