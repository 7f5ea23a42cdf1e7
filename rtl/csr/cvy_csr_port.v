module cvy_csr_port (
    clk,
    rst_n,
    beat,
    last,
    error,
    keep,
    dlc,
    fdf,
    frame_valid,
    frame_len
);

  `include "cvy_defs.vh"
  `include "cvy_regs.vh"

  parameter CAN = 0;
  parameter FRAME_LEN_W = 16;

  localparam HEAD_W = 7;

  input wire clk;
  input wire rst_n;
  input wire beat;
  input wire last;
  input wire error;
  input wire [KEEP_W-1:0] keep;
  input wire [DLC_W-1:0] dlc;
  input wire fdf;
  output reg frame_valid;
  output reg [FRAME_LEN_W-1:0] frame_len;

  reg beat_q;
  reg last_q;
  reg error_q;
  reg [KEEP_W-1:0] keep_q;
  reg [DLC_W-1:0] dlc_q;
  reg fdf_q;
  reg open;
  reg [FRAME_LEN_W-1:0] sum;
  reg [HEAD_W-1:0] beat_bytes;
  wire [FRAME_LEN_W:0] total;
  wire [FRAME_LEN_W-1:0] length;
  integer lane;

  // port signals, registered
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= 1'b0;
    end else begin
      beat_q <= beat;
    end
  end

  always @(posedge clk) begin
    last_q  <= last;
    error_q <= error;
    keep_q  <= keep;
    dlc_q   <= dlc;
    fdf_q   <= fdf;
  end

  // A CAN frame counts the length of its code with its first beat, an
  // Ethernet frame the valid bytes of every beat.
  always @* begin
    beat_bytes = {HEAD_W{1'b0}};
    if (CAN) begin
      if (!open) begin
        if (!fdf_q && dlc_q > 4'd8) begin
          beat_bytes = 7'd8;
        end else begin
          case (dlc_q)
            4'd9: beat_bytes = 7'd12;
            4'd10: beat_bytes = 7'd16;
            4'd11: beat_bytes = 7'd20;
            4'd12: beat_bytes = 7'd24;
            4'd13: beat_bytes = 7'd32;
            4'd14: beat_bytes = 7'd48;
            4'd15: beat_bytes = 7'd64;
            default: beat_bytes = {3'd0, dlc_q};
          endcase
        end
      end
    end else begin
      for (lane = 0; lane < KEEP_W; lane = lane + 1) begin
        beat_bytes = beat_bytes + {{(HEAD_W - 1) {1'b0}}, keep_q[lane]};
      end
    end
  end

  assign total  = {1'b0, sum} + {{(FRAME_LEN_W + 1 - HEAD_W) {1'b0}}, beat_bytes};

  // an endless frame saturates rather than wraps
  assign length = total[FRAME_LEN_W] ? {FRAME_LEN_W{1'b1}} : total[FRAME_LEN_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open <= 1'b0;
      sum <= {FRAME_LEN_W{1'b0}};
      frame_valid <= 1'b0;
      frame_len <= {FRAME_LEN_W{1'b0}};
    end else begin
      frame_valid <= beat_q && last_q && !error_q;
      if (beat_q) begin
        open <= !last_q;
        sum <= last_q ? {FRAME_LEN_W{1'b0}} : length;
        frame_len <= length;
      end
    end
  end

endmodule
