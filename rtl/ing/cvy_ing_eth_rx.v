module cvy_ing_eth_rx (
    clk,
    rst_n,
    init_done,
    rx_tdata,
    rx_tkeep,
    rx_tvalid,
    rx_tready,
    rx_tlast,
    rx_tuser,
    time_ns,
    time_frac,
    epoch,
    beat_valid_s1,
    beat_data_s1,
    beat_last_s1,
    beat_user_s1,
    beat_index_s1,
    beat_count_s1,
    beat_stamp_s1,
    beat_frac_s1
);

  `include "cvy_defs.vh"

  localparam INDEX_W = 9;
  localparam INDEX_MAX = 9'd511;

  input wire clk;
  input wire rst_n;
  input wire init_done;
  input wire [BEAT_W-1:0] rx_tdata;
  input wire [KEEP_W-1:0] rx_tkeep;
  input wire rx_tvalid;
  output wire rx_tready;
  input wire rx_tlast;
  input wire rx_tuser;
  input wire [TIME_W-1:0] time_ns;
  input wire [FRAC_W-1:0] time_frac;
  input wire [EPOCH_W-1:0] epoch;
  output reg beat_valid_s1;
  output reg [BEAT_W-1:0] beat_data_s1;
  output reg beat_last_s1;
  output reg beat_user_s1;
  output reg [INDEX_W-1:0] beat_index_s1;
  output reg [3:0] beat_count_s1;
  output reg [STAMP_W-1:0] beat_stamp_s1;
  output reg [FRAC_W-1:0] beat_frac_s1;

  reg ready;
  reg synced;
  reg [INDEX_W-1:0] index;

  wire take;
  wire accept;
  reg [3:0] keep_count;
  integer i;

  assign rx_tready = ready;
  assign take = rx_tvalid && ready;
  assign accept = take && synced;

  // valid bytes are contiguous from byte 0
  always @(*) begin
    keep_count = 4'd0;
    for (i = 0; i < KEEP_W; i = i + 1) begin
      if (rx_tkeep[i]) begin
        keep_count = i[3:0] + 4'd1;
      end
    end
  end

  // the first frame after initialization may be cut, so it is dropped whole
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready <= 1'b0;
      synced <= 1'b0;
      index <= {INDEX_W{1'b0}};
      beat_valid_s1 <= 1'b0;
    end else begin
      ready <= init_done;
      if (take && rx_tlast) begin
        synced <= 1'b1;
      end
      if (accept) begin
        if (rx_tlast) begin
          index <= {INDEX_W{1'b0}};
        end else if (index != INDEX_MAX) begin
          index <= index + 1'b1;
        end
      end
      beat_valid_s1 <= accept;
    end
  end

  // The beat registers load in every cycle the port is ready and not only
  // on an accepted beat, which keeps the late rx_tvalid off their enables.
  // Every reader takes them only with beat_valid_s1.
  always @(posedge clk) begin
    if (ready) begin
      beat_data_s1  <= rx_tdata;
      beat_last_s1  <= rx_tlast;
      beat_user_s1  <= rx_tuser;
      beat_index_s1 <= index;
      beat_count_s1 <= keep_count;
      beat_stamp_s1 <= {epoch, time_ns};
      beat_frac_s1  <= time_frac;
    end
  end

endmodule
