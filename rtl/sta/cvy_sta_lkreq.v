module cvy_sta_lkreq (
    clk,
    rst_n,
    lk_pending,
    lk_grant,
    lk_entry,
    lk_key,
    kinfo_wr_en,
    kinfo_wr_tag,
    kinfo_wr_key,
    sta_lk_valid,
    lkp_lk_ready,
    sta_lk_key,
    sta_lk_tag
);

  `include "cvy_defs.vh"

  localparam FIFO_DEPTH = 4;
  localparam FIFO_IDX_W = 2;
  localparam FIFO_PTR_W = FIFO_IDX_W + 1;
  localparam [FIFO_PTR_W-1:0] FIFO_LIMIT = FIFO_DEPTH;

  input wire clk;
  input wire rst_n;
  input wire [NUM_CHAN-1:0] lk_pending;
  output wire [NUM_CHAN-1:0] lk_grant;
  input wire [NUM_CHAN*ROQ_IDX_W-1:0] lk_entry;
  input wire [NUM_CHAN*KEY_W-1:0] lk_key;
  output reg kinfo_wr_en;
  output reg [TAG_W-1:0] kinfo_wr_tag;
  output reg [KEY_W-1:0] kinfo_wr_key;
  output wire sta_lk_valid;
  input wire lkp_lk_ready;
  output wire [KEY_W-1:0] sta_lk_key;
  output wire [TAG_W-1:0] sta_lk_tag;

  reg valid_s1;
  reg [CHAN_W-1:0] chan_s1;
  reg [ROQ_IDX_W-1:0] entry_s1;
  reg [KEY_W-1:0] fifo_key[0:FIFO_DEPTH-1];
  reg [TAG_W-1:0] fifo_tag[0:FIFO_DEPTH-1];
  reg [FIFO_PTR_W-1:0] fifo_wr;
  reg [FIFO_PTR_W-1:0] fifo_rd;

  wire [FIFO_PTR_W-1:0] fifo_used;
  wire [FIFO_PTR_W-1:0] in_flight;
  wire credit;
  wire [NUM_CHAN-1:0] rr_grant;
  wire fifo_pop;
  reg [CHAN_W-1:0] grant_chan_s0;
  reg [ROQ_IDX_W-1:0] grant_entry_s0;
  reg [KEY_W-1:0] key_s1;
  integer chan;

  // issue only while the fifo can take every read in flight
  assign fifo_used = fifo_wr - fifo_rd;
  assign in_flight = fifo_used + {{(FIFO_PTR_W - 1) {1'b0}}, valid_s1} +
      {{(FIFO_PTR_W - 1) {1'b0}}, kinfo_wr_en};
  assign credit = (in_flight < FIFO_LIMIT);

  cvy_sta_rr #(
      .N(NUM_CHAN)
  ) u_rr (
      .clk(clk),
      .rst_n(rst_n),
      .req(lk_pending),
      .advance(credit),
      .grant(rr_grant)
  );

  assign lk_grant = credit ? rr_grant : {NUM_CHAN{1'b0}};

  always @(*) begin
    grant_chan_s0  = {CHAN_W{1'b0}};
    grant_entry_s0 = {ROQ_IDX_W{1'b0}};
    for (chan = 0; chan < NUM_CHAN; chan = chan + 1) begin
      if (rr_grant[chan]) begin
        grant_chan_s0  = chan[CHAN_W-1:0];
        grant_entry_s0 = lk_entry[chan*ROQ_IDX_W+:ROQ_IDX_W];
      end
    end
  end

  // key ram read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      chan_s1  <= {CHAN_W{1'b0}};
      entry_s1 <= {ROQ_IDX_W{1'b0}};
    end else begin
      valid_s1 <= |lk_grant;
      chan_s1  <= grant_chan_s0;
      entry_s1 <= grant_entry_s0;
    end
  end

  always @(*) begin
    key_s1 = {KEY_W{1'b0}};
    for (chan = 0; chan < NUM_CHAN; chan = chan + 1) begin
      if (chan_s1 == chan[CHAN_W-1:0]) begin
        key_s1 = lk_key[chan*KEY_W+:KEY_W];
      end
    end
  end

  // key copy for commit, and the request fifo
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kinfo_wr_en  <= 1'b0;
      kinfo_wr_tag <= {TAG_W{1'b0}};
      kinfo_wr_key <= {KEY_W{1'b0}};
    end else begin
      kinfo_wr_en  <= valid_s1;
      kinfo_wr_tag <= {chan_s1, entry_s1};
      kinfo_wr_key <= key_s1;
    end
  end

  assign fifo_pop = sta_lk_valid && lkp_lk_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr <= {FIFO_PTR_W{1'b0}};
      fifo_rd <= {FIFO_PTR_W{1'b0}};
    end else begin
      if (kinfo_wr_en) begin
        fifo_wr <= fifo_wr + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd <= fifo_rd + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (kinfo_wr_en) begin
      fifo_key[fifo_wr[FIFO_IDX_W-1:0]] <= kinfo_wr_key;
      fifo_tag[fifo_wr[FIFO_IDX_W-1:0]] <= kinfo_wr_tag;
    end
  end

  assign sta_lk_valid = (fifo_wr != fifo_rd);
  assign sta_lk_key   = fifo_key[fifo_rd[FIFO_IDX_W-1:0]];
  assign sta_lk_tag   = fifo_tag[fifo_rd[FIFO_IDX_W-1:0]];

endmodule
