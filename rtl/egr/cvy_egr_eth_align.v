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
  localparam GROUP_W = 16;
  localparam WIN_GROUPS = WIN_W / GROUP_W;
  localparam BEAT_GROUPS = BEAT_W / GROUP_W;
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

  // Each group of 16 bits of the window, the accumulator and the beat data
  // takes its load enable and select from register copies of b_valid,
  // flush_pending and the chunk's beat decode, taken from their next
  // values, so that beat_stop meets only the last gate of each enable. The
  // copies carry keep, or synthesis joins them. The last beat_flush copy
  // serves the byte mask and the beat flags.
  (* keep *) reg [WIN_GROUPS-1:0] window_empty;
  (* keep *) reg [WIN_GROUPS-1:0] window_open;
  (* keep *) reg [BEAT_GROUPS-1:0] acc_busy;
  (* keep *) reg [BEAT_GROUPS-1:0] acc_clear;
  (* keep *) reg [BEAT_GROUPS-1:0] acc_high;
  (* keep *) reg [BEAT_GROUPS:0] beat_flush;

  reg [BEAT_W-1:0] masked;
  wire [WIN_W-1:0] shifted;
  wire [CNT_W-1:0] total;
  wire [WIN_W-1:0] merged;
  wire c_take;
  wire c_load;
  wire do_flush;
  wire b_push;
  wire b_end;
  wire b_valid_next;
  wire b_push_next;
  wire b_end_next;
  wire flush_next;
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
  assign c_load = ck_ready && ck_valid;

  assign merged = {{BEAT_W{1'b0}}, acc} | b_window;

  // the chunk completes a beat, or ends the frame within it
  assign b_push = b_last || (b_total >= FULL_CHUNK);
  assign b_end = b_last && (b_total <= FULL_CHUNK);

  // next values for the copies
  assign b_valid_next = ck_ready ? ck_valid : b_valid;
  assign b_push_next = c_load ? (ck_last || (total >= FULL_CHUNK)) : b_push;
  assign b_end_next = c_load ? (ck_last && (total <= FULL_CHUNK)) : b_end;
  assign flush_next = do_flush ? 1'b0 : (c_take && b_push && !b_end) ? b_last : flush_pending;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset  <= {OFS_W{1'b0}};
      b_valid <= 1'b0;
      b_total <= {CNT_W{1'b0}};
      b_last  <= 1'b0;
    end else if (ck_ready) begin
      b_valid <= ck_valid;
      if (ck_valid) begin
        b_total <= total;
        b_last  <= ck_last;
        offset  <= ck_last ? {OFS_W{1'b0}} : total[OFS_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_pending <= 1'b0;
      flush_count <= {CNT_W{1'b0}};
      in_frame <= 1'b0;
      beat_push <= 1'b0;
      window_empty <= {WIN_GROUPS{1'b1}};
      window_open <= {WIN_GROUPS{1'b1}};
      acc_busy <= {BEAT_GROUPS{1'b0}};
      acc_clear <= {BEAT_GROUPS{1'b0}};
      acc_high <= {BEAT_GROUPS{1'b0}};
      beat_flush <= {(BEAT_GROUPS + 1) {1'b0}};
    end else begin
      flush_pending <= flush_next;
      beat_push <= do_flush || (c_take && b_push);
      if (do_flush) begin
        in_frame <= 1'b0;
      end else if (c_take && b_push) begin
        in_frame <= !b_end;
      end
      if (c_take && b_push && !b_end) begin
        flush_count <= b_total - FULL_CHUNK;
      end

      window_empty <= {WIN_GROUPS{!b_valid_next}};
      window_open <= {WIN_GROUPS{!flush_next}};
      acc_busy <= {BEAT_GROUPS{flush_next || b_valid_next}};
      acc_clear <= {BEAT_GROUPS{flush_next || b_end_next}};
      acc_high <= {BEAT_GROUPS{b_push_next}};
      beat_flush <= {(BEAT_GROUPS + 1) {flush_next}};
    end
  end

  // The window loads whether or not a chunk is offered, because it is read
  // only while b_valid is set. The beat outputs load every cycle, because
  // the beat FIFO takes them only with beat_push.
  genvar g;
  generate
    for (g = 0; g < WIN_GROUPS; g = g + 1) begin : g_window
      localparam LOW = g * GROUP_W;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          b_window[LOW+:GROUP_W] <= {GROUP_W{1'b0}};
        end else if (window_empty[g] | (window_open[g] & !beat_stop)) begin
          b_window[LOW+:GROUP_W] <= shifted[LOW+:GROUP_W];
        end
      end
    end

    for (g = 0; g < BEAT_GROUPS; g = g + 1) begin : g_beat
      localparam LOW = g * GROUP_W;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          acc[LOW+:GROUP_W] <= {GROUP_W{1'b0}};
        end else if (acc_busy[g] & !beat_stop) begin
          if (acc_clear[g]) begin
            acc[LOW+:GROUP_W] <= {GROUP_W{1'b0}};
          end else if (acc_high[g]) begin
            acc[LOW+:GROUP_W] <= merged[BEAT_W+LOW+:GROUP_W];
          end else begin
            acc[LOW+:GROUP_W] <= merged[LOW+:GROUP_W];
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          beat_data[LOW+:GROUP_W] <= {GROUP_W{1'b0}};
        end else begin
          beat_data[LOW+:GROUP_W] <= beat_flush[g] ? acc[LOW+:GROUP_W] : merged[LOW+:GROUP_W];
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_keep  <= {KEEP_W{1'b0}};
      beat_last  <= 1'b0;
      beat_first <= 1'b0;
    end else if (beat_flush[BEAT_GROUPS]) begin
      beat_keep  <= keep_of(flush_count);
      beat_last  <= 1'b1;
      beat_first <= 1'b0;
    end else begin
      beat_keep  <= b_end ? keep_of(b_total) : {KEEP_W{1'b1}};
      beat_last  <= b_end;
      beat_first <= !in_frame;
    end
  end

endmodule
