module cvy_egr_can_dec (
    clk,
    rst_n,
    drop_valid,
    drop_handle,
    done_valid,
    done_ready,
    done_handle,
    drop_dec_valid,
    drop_dec_handle,
    done_dec_valid,
    done_dec_handle
);

  `include "cvy_defs.vh"

  input clk;
  input rst_n;
  input drop_valid;
  input [CELL_IDX_W-1:0] drop_handle;
  input done_valid;
  output done_ready;
  input [CELL_IDX_W-1:0] done_handle;
  output reg drop_dec_valid;
  output reg [CELL_IDX_W-1:0] drop_dec_handle;
  output reg done_dec_valid;
  output reg [CELL_IDX_W-1:0] done_dec_handle;

  // The pending table takes a drop and a sent frame in every cycle, so
  // neither waits here.
  assign done_ready = 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_dec_valid <= 1'b0;
      done_dec_valid <= 1'b0;
    end else begin
      drop_dec_valid <= drop_valid;
      done_dec_valid <= done_valid;
    end
  end

  always @(posedge clk) begin
    if (drop_valid) begin
      drop_dec_handle <= drop_handle;
    end
    if (done_valid) begin
      done_dec_handle <= done_handle;
    end
  end

endmodule
