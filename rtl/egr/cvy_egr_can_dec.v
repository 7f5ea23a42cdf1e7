module cvy_egr_can_dec (
    clk,
    rst_n,
    drop_valid,
    drop_handle,
    done_valid,
    done_ready,
    done_handle,
    ref_dec_valid,
    ref_dec_ready,
    ref_dec_handle
);

  `include "cvy_defs.vh"

  // Drops arrive at up to one per cycle and are never refused, so they wait
  // here for the shared decrement port. Sixteen covers a burst of drops
  // while the port serves other egresses.
  // deep enough for a burst of 128 commits to a full queue
  localparam DROP_DEPTH = CAN_DROP_DEPTH;
  localparam DROP_PTR_W = CAN_DROP_PTR_W;

  input clk;
  input rst_n;
  input drop_valid;
  input [CELL_IDX_W-1:0] drop_handle;
  input done_valid;
  output done_ready;
  input [CELL_IDX_W-1:0] done_handle;
  output reg ref_dec_valid;
  input ref_dec_ready;
  output reg [CELL_IDX_W-1:0] ref_dec_handle;

  reg [DROP_DEPTH*CELL_IDX_W-1:0] fifo_handle;
  reg [DROP_PTR_W:0] fifo_wr_ptr;
  reg [DROP_PTR_W:0] fifo_rd_ptr;
  reg done_first;

  wire fifo_empty;
  wire [CELL_IDX_W-1:0] fifo_head;
  wire out_free;
  wire take_done;
  wire take_drop;

  // drop fifo
  assign fifo_empty = fifo_wr_ptr == fifo_rd_ptr;
  assign fifo_head  = fifo_handle[fifo_rd_ptr[DROP_PTR_W-1:0]*CELL_IDX_W+:CELL_IDX_W];

  always @(posedge clk) begin
    if (drop_valid) begin
      fifo_handle[fifo_wr_ptr[DROP_PTR_W-1:0]*CELL_IDX_W+:CELL_IDX_W] <= drop_handle;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr <= {(DROP_PTR_W + 1) {1'b0}};
      fifo_rd_ptr <= {(DROP_PTR_W + 1) {1'b0}};
    end else begin
      if (drop_valid) begin
        fifo_wr_ptr <= fifo_wr_ptr + 1'b1;
      end
      if (take_drop) begin
        fifo_rd_ptr <= fifo_rd_ptr + 1'b1;
      end
    end
  end

  // alternate between sent frames and drops
  assign out_free   = ~ref_dec_valid | ref_dec_ready;
  assign take_done  = out_free & done_valid & (fifo_empty | done_first);
  assign take_drop  = out_free & ~fifo_empty & ~take_done;
  assign done_ready = take_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_dec_valid <= 1'b0;
      done_first <= 1'b0;
    end else begin
      if (out_free) begin
        ref_dec_valid <= take_done | take_drop;
      end
      if (take_done) begin
        done_first <= 1'b0;
      end else if (take_drop) begin
        done_first <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (take_done) begin
      ref_dec_handle <= done_handle;
    end else if (take_drop) begin
      ref_dec_handle <= fifo_head;
    end
  end

endmodule
