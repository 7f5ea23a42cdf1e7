module cvy_egr_eth_out (
    clk,
    rst_n,
    cfg_port_speed,
    beat_valid,
    beat_data,
    beat_keep,
    beat_last,
    beat_first,
    beat_pop,
    cost_valid,
    cost_data,
    cost_pop,
    tx_tdata,
    tx_tkeep,
    tx_tvalid,
    tx_tready,
    tx_tlast,
    tx_tuser,
    sent
);

  `include "cvy_defs.vh"

  localparam SPEED_W = 4;
  localparam GAIN_W = 6;
  localparam COST_W = 16;
  localparam CREDIT_W = COST_W + 2;
  localparam [SPEED_W-1:0] SPEED_MAX = 4'd10;
  localparam [KEEP_W-1:0] RESET_KEEP = 8'h01;

  input wire clk;
  input wire rst_n;
  input wire [SPEED_W-1:0] cfg_port_speed;
  input wire beat_valid;
  input wire [BEAT_W-1:0] beat_data;
  input wire [KEEP_W-1:0] beat_keep;
  input wire beat_last;
  input wire beat_first;
  output wire beat_pop;
  input wire cost_valid;
  input wire [COST_W-1:0] cost_data;
  output wire cost_pop;
  output wire [BEAT_W-1:0] tx_tdata;
  output wire [KEEP_W-1:0] tx_tkeep;
  output wire tx_tvalid;
  input wire tx_tready;
  output wire tx_tlast;
  output wire tx_tuser;
  output reg sent;

  // one error beat closes a frame that a reset may have cut
  reg running;
  reg reset_beat;

  // pacing: 24 units a byte, 5 units per Gb/s a cycle
  reg [GAIN_W-1:0] gain;
  reg signed [CREDIT_W-1:0] credit;

  // Two-entry output register, so that tready only reaches flops. A beat
  // leaves the pacing logic when the spare entry is free.
  localparam OUT_W = BEAT_W + KEEP_W + 2;

  localparam SIDE_W = KEEP_W + 2;

  reg head_valid;
  reg [BEAT_W-1:0] head_beat;
  reg [SIDE_W-1:0] head_side;
  reg spare_valid;
  reg [BEAT_W-1:0] spare_beat;
  reg [SIDE_W-1:0] spare_side;
  wire head_free;

  wire [SPEED_W-1:0] speed;
  wire line_free;
  wire frame_ok;
  wire beat_ready;
  wire src_valid;
  wire [OUT_W-1:0] src_data;
  wire handshake;
  wire start;
  wire reset_out;

  assign speed = ((cfg_port_speed == {SPEED_W{1'b0}}) || (cfg_port_speed > SPEED_MAX)) ?
      SPEED_MAX : cfg_port_speed;

  assign line_free = !credit[CREDIT_W-1];
  assign frame_ok = beat_valid && (!beat_first || (cost_valid && line_free));

  assign reset_out = running && reset_beat;
  assign src_valid = reset_out || (!reset_beat && frame_ok);
  assign src_data = reset_beat ? {1'b1, 1'b1, RESET_KEEP, {BEAT_W{1'b0}}} :
      {1'b0, beat_last, beat_keep, beat_data};

  assign beat_ready = !spare_valid;
  assign handshake = src_valid && beat_ready;
  assign beat_pop = handshake && !reset_beat;
  assign start = beat_pop && beat_first;
  assign cost_pop = start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      reset_beat <= 1'b1;
      gain <= {GAIN_W{1'b0}};
      credit <= {CREDIT_W{1'b0}};
      sent <= 1'b0;
    end else begin
      running <= 1'b1;
      if (handshake && reset_beat) begin
        reset_beat <= 1'b0;
      end

      gain <= {speed, 2'b00} + {2'b00, speed};

      // a start spends the frame's time; a positive remainder below one cycle is kept
      if (start) begin
        credit <= credit + $signed({{(CREDIT_W - GAIN_W) {1'b0}}, gain}) -
            $signed({{(CREDIT_W - COST_W) {1'b0}}, cost_data});
      end else if (!line_free) begin
        credit <= credit + $signed({{(CREDIT_W - GAIN_W) {1'b0}}, gain});
      end

      sent <= beat_pop && beat_last;
    end
  end

  // output register
  assign head_free = !head_valid || tx_tready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid  <= 1'b0;
      spare_valid <= 1'b0;
    end else if (head_free) begin
      head_valid  <= spare_valid || handshake;
      spare_valid <= 1'b0;
    end else if (handshake) begin
      spare_valid <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (head_free) begin
      if (spare_valid) begin
        head_beat <= spare_beat;
      end else if (handshake) begin
        head_beat <= src_data[BEAT_W-1:0];
      end
    end else if (handshake) begin
      spare_beat <= src_data[BEAT_W-1:0];
    end
  end

  // keep, last and user are reset, so they are known whenever tvalid is low
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_side  <= {SIDE_W{1'b0}};
      spare_side <= {SIDE_W{1'b0}};
    end else if (head_free) begin
      if (spare_valid) begin
        head_side <= spare_side;
      end else if (handshake) begin
        head_side <= src_data[BEAT_W+:SIDE_W];
      end
    end else if (handshake) begin
      spare_side <= src_data[BEAT_W+:SIDE_W];
    end
  end

  assign tx_tvalid = head_valid;
  assign tx_tdata  = head_beat;
  assign tx_tkeep  = head_side[0+:KEEP_W];
  assign tx_tlast  = head_side[KEEP_W];
  assign tx_tuser  = head_side[KEEP_W+1];

endmodule
