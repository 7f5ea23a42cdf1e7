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

  // Two-entry output queue, read and written at pointers of its own. The
  // ready input then only reaches the valid flags and the read pointer, and
  // the free entries load the beat head every cycle without a handshake.
  localparam SIDE_W = KEEP_W + 2;
  localparam USER_BIT = KEEP_W + 1;

  reg [1:0] slot_valid;
  reg wr_sel;
  reg rd_sel;
  reg [BEAT_W-1:0] slot0_beat;
  reg [BEAT_W-1:0] slot1_beat;
  reg [SIDE_W-1:0] slot0_side;
  reg [SIDE_W-1:0] slot1_side;
  wire [SIDE_W-1:0] out_side;
  wire slots_full;
  wire push;
  wire pop;

  wire [SPEED_W-1:0] speed;
  wire line_free;
  wire frame_ok;
  wire beat_ready;
  wire src_valid;
  wire [SIDE_W-1:0] src_side;
  wire handshake;
  wire start;
  wire reset_out;

  assign speed = ((cfg_port_speed == {SPEED_W{1'b0}}) || (cfg_port_speed > SPEED_MAX)) ?
      SPEED_MAX : cfg_port_speed;

  assign line_free = !credit[CREDIT_W-1];
  assign frame_ok = beat_valid && (!beat_first || (cost_valid && line_free));

  assign reset_out = running && reset_beat;
  assign src_valid = reset_out || (!reset_beat && frame_ok);
  assign src_side = reset_beat ? {1'b1, 1'b1, RESET_KEEP} : {1'b0, beat_last, beat_keep};

  assign slots_full = slot_valid[0] && slot_valid[1];
  assign beat_ready = !slots_full;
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

  // output queue
  assign push = handshake;
  assign pop  = tx_tvalid && tx_tready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid <= 2'b00;
      wr_sel <= 1'b0;
      rd_sel <= 1'b0;
    end else begin
      if (push) begin
        wr_sel <= !wr_sel;
      end
      if (pop) begin
        rd_sel <= !rd_sel;
      end
      slot_valid[0] <= (slot_valid[0] && !(pop && !rd_sel)) || (push && !wr_sel);
      slot_valid[1] <= (slot_valid[1] && !(pop && rd_sel)) || (push && wr_sel);
    end
  end

  always @(posedge clk) begin
    if (!slot_valid[0]) begin
      slot0_beat <= beat_data;
    end
    if (!slot_valid[1]) begin
      slot1_beat <= beat_data;
    end
  end

  // keep, last and user are reset, so they are known whenever tvalid is low
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot0_side <= {SIDE_W{1'b0}};
      slot1_side <= {SIDE_W{1'b0}};
    end else begin
      if (push && !wr_sel) begin
        slot0_side <= src_side;
      end
      if (push && wr_sel) begin
        slot1_side <= src_side;
      end
    end
  end

  // The reset beat carries zero data. The user flag clears the data at the
  // output, which keeps reset_beat off the 64 data flops of each entry.
  assign out_side  = rd_sel ? slot1_side : slot0_side;
  assign tx_tvalid = rd_sel ? slot_valid[1] : slot_valid[0];
  assign tx_tdata  = (rd_sel ? slot1_beat : slot0_beat) & {BEAT_W{!out_side[USER_BIT]}};
  assign tx_tkeep  = out_side[0+:KEEP_W];
  assign tx_tlast  = out_side[KEEP_W];
  assign tx_tuser  = out_side[USER_BIT];

endmodule
