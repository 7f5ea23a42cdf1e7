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
  localparam GROUP_W = 16;
  localparam GROUPS = BEAT_W / GROUP_W;

  reg [1:0] slot_valid;
  wire [1:0] slot_valid_next;
  reg wr_sel;
  reg rd_sel;
  reg [BEAT_W-1:0] slot0_beat;
  reg [BEAT_W-1:0] slot1_beat;
  reg [SIDE_W-1:0] slot0_side;
  reg [SIDE_W-1:0] slot1_side;

  // The data of each slot loads under register copies of its free flag, one
  // per group of 16 bits, so that the valid flags that decide the handshake
  // drive a light load. The copies carry keep, or synthesis joins them.
  (* keep *) reg [GROUPS-1:0] slot0_free;
  (* keep *) reg [GROUPS-1:0] slot1_free;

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
  wire signed [CREDIT_W-1:0] gain_signed;

  assign speed = ((cfg_port_speed == {SPEED_W{1'b0}}) || (cfg_port_speed > SPEED_MAX)) ?
      SPEED_MAX : cfg_port_speed;

  assign gain_signed = $signed({{(CREDIT_W - GAIN_W) {1'b0}}, gain});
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

      // A start spends the frame's time, and the remainder left when the line
      // frees is kept for the next frame. An idle line trims it to one
      // cycle's gain at the present speed, because a remainder earned at a
      // higher speed is worth several cycles at a lower one and would start
      // the next frame early.
      if (start) begin
        credit <= credit + gain_signed - $signed({{(CREDIT_W - COST_W) {1'b0}}, cost_data});
      end else if (!line_free) begin
        credit <= credit + gain_signed;
      end else if (credit > gain_signed) begin
        credit <= gain_signed;
      end

      sent <= beat_pop && beat_last;
    end
  end

  // output queue
  assign push = handshake;
  assign pop  = tx_tvalid && tx_tready;

  assign slot_valid_next[0] = (slot_valid[0] && !(pop && !rd_sel)) || (push && !wr_sel);
  assign slot_valid_next[1] = (slot_valid[1] && !(pop && rd_sel)) || (push && wr_sel);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid <= 2'b00;
      wr_sel <= 1'b0;
      rd_sel <= 1'b0;
      slot0_free <= {GROUPS{1'b1}};
      slot1_free <= {GROUPS{1'b1}};
    end else begin
      if (push) begin
        wr_sel <= !wr_sel;
      end
      if (pop) begin
        rd_sel <= !rd_sel;
      end
      slot_valid <= slot_valid_next;
      slot0_free <= {GROUPS{!slot_valid_next[0]}};
      slot1_free <= {GROUPS{!slot_valid_next[1]}};
    end
  end

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      always @(posedge clk) begin
        if (slot0_free[group]) begin
          slot0_beat[group*GROUP_W+:GROUP_W] <= beat_data[group*GROUP_W+:GROUP_W];
        end
        if (slot1_free[group]) begin
          slot1_beat[group*GROUP_W+:GROUP_W] <= beat_data[group*GROUP_W+:GROUP_W];
        end
      end
    end
  endgenerate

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
