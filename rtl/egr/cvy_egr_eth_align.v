module cvy_egr_eth_align (
    clk,
    rst_n,
    ck_valid,
    ck_ready,
    ck_data,
    ck_count,
    ck_last,
    beat_stop,
    beat_push,
    beat_data,
    beat_keep,
    beat_last,
    beat_first
);

  `include "cvy_defs.vh"

  localparam CNT_W = 4;
  localparam OFS_W = 3;
  localparam WIN_W = 2 * BEAT_W;
  localparam [CNT_W-1:0] FULL_CHUNK = 4'd8;

  input wire clk;
  input wire rst_n;
  input wire ck_valid;
  output wire ck_ready;
  input wire [BEAT_W-1:0] ck_data;
  input wire [CNT_W-1:0] ck_count;
  input wire ck_last;
  input wire beat_stop;
  output reg beat_push;
  output reg [BEAT_W-1:0] beat_data;
  output reg [KEEP_W-1:0] beat_keep;
  output reg beat_last;
  output reg beat_first;

  // byte offset of the next chunk inside the beat being filled
  reg [OFS_W-1:0] offset;

  // shifted chunk
  reg b_valid;
  reg [WIN_W-1:0] b_window;
  reg [CNT_W-1:0] b_total;
  reg b_last;

  // bytes waiting for a full beat
  reg [BEAT_W-1:0] acc;
  reg flush_pending;
  reg [CNT_W-1:0] flush_count;
  reg in_frame;

  reg [BEAT_W-1:0] masked;
  wire [WIN_W-1:0] shifted;
  wire [CNT_W-1:0] total;
  wire [WIN_W-1:0] merged;
  wire c_take;
  wire do_flush;
  integer i;

  function [KEEP_W-1:0] keep_of;
    input [CNT_W-1:0] bytes;
    integer k;
    begin
      keep_of = {KEEP_W{1'b0}};
      for (k = 0; k < KEEP_W; k = k + 1) begin
        keep_of[k] = (k < bytes);
      end
    end
  endfunction

  always @* begin
    for (i = 0; i < KEEP_W; i = i + 1) begin
      masked[i*8+:8] = (i < ck_count) ? ck_data[i*8+:8] : 8'h00;
    end
  end

  assign shifted = {{BEAT_W{1'b0}}, masked} << {offset, 3'b000};
  assign total = {1'b0, offset} + ck_count;

  assign do_flush = flush_pending && !beat_stop;
  assign c_take = b_valid && !flush_pending && !beat_stop;
  assign ck_ready = !b_valid || c_take;

  assign merged = {{BEAT_W{1'b0}}, acc} | b_window;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset   <= {OFS_W{1'b0}};
      b_valid  <= 1'b0;
      b_window <= {WIN_W{1'b0}};
      b_total  <= {CNT_W{1'b0}};
      b_last   <= 1'b0;
    end else if (ck_ready) begin
      b_valid <= ck_valid;
      if (ck_valid) begin
        b_window <= shifted;
        b_total  <= total;
        b_last   <= ck_last;
        offset   <= ck_last ? {OFS_W{1'b0}} : total[OFS_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc <= {BEAT_W{1'b0}};
      flush_pending <= 1'b0;
      flush_count <= {CNT_W{1'b0}};
      in_frame <= 1'b0;
      beat_push <= 1'b0;
      beat_data <= {BEAT_W{1'b0}};
      beat_keep <= {KEEP_W{1'b0}};
      beat_last <= 1'b0;
      beat_first <= 1'b0;
    end else begin
      beat_push <= 1'b0;
      if (do_flush) begin
        beat_push <= 1'b1;
        beat_data <= acc;
        beat_keep <= keep_of(flush_count);
        beat_last <= 1'b1;
        beat_first <= 1'b0;
        acc <= {BEAT_W{1'b0}};
        flush_pending <= 1'b0;
        in_frame <= 1'b0;
      end else if (c_take) begin
        if (b_last || (b_total >= FULL_CHUNK)) begin
          beat_push  <= 1'b1;
          beat_data  <= merged[BEAT_W-1:0];
          beat_first <= !in_frame;
          in_frame   <= 1'b1;
          if (b_last && (b_total <= FULL_CHUNK)) begin
            beat_keep <= keep_of(b_total);
            beat_last <= 1'b1;
            acc <= {BEAT_W{1'b0}};
            in_frame <= 1'b0;
          end else begin
            beat_keep <= {KEEP_W{1'b1}};
            beat_last <= 1'b0;
            acc <= merged[WIN_W-1:BEAT_W];
            flush_pending <= b_last;
            flush_count <= b_total - FULL_CHUNK;
          end
        end else begin
          acc <= merged[BEAT_W-1:0];
        end
      end
    end
  end

endmodule
