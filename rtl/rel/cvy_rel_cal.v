module cvy_rel_cal (
    clk,
    rst_n,
    time_ns,
    epoch,
    cfg_delay_ns,
    sta_out_valid,
    sta_out_dest,
    sta_out_entry,
    sta_out_delayed,
    sta_out_delay_class,
    sta_out_stamp,
    imm_valid,
    imm_dest,
    imm_entry,
    move_ready,
    move_valid,
    move_dest,
    move_entry,
    move_due,
    move_epoch
);

  `include "cvy_defs.vh"

  localparam NUM_DELAY_CLASS = 8;
  localparam DELAY_W = 32;
  localparam NUM_FIFO = NUM_PORT * NUM_DELAY_CLASS;
  localparam FIFO_W = PORT_W + DELAY_CLASS_W;
  localparam NUM_ENTRY = 4096;
  localparam ADDR_W = 12;
  localparam FREE_COUNT_W = ADDR_W + 1;
  localparam SEQ_W = 4;
  localparam DUE_W = 18;
  localparam ORDER_W = 10;
  localparam [ORDER_W-1:0] KEY_NONE = {ORDER_W{1'b1}};
  // look-ahead in ns, longer than the 128 moves that can fall due together
  // plus the tree depth, and shorter than the 500 ns minimum delay
  localparam [ORDER_W-2:0] WINDOW_NS = 9'd320;
  // entries of an earlier epoch sort as if due in this many ns, so that
  // a long flush does not hold back entries that fall due meanwhile; a
  // fifo with entries of the new epoch behind them is flushed sooner, and
  // a flush chain gives way to entries due within URGENT_NS
  localparam [ORDER_W-2:0] FLUSH_NS = 9'd64;
  localparam [ORDER_W-2:0] BLOCKED_NS = 9'd32;
  localparam [ORDER_W-2:0] URGENT_NS = 9'd32;
  localparam DUE_TAG_W = DUE_W + EPOCH_W;
  localparam LEAF_W = SEQ_W + DUE_TAG_W;
  localparam STORE_W = DUE_TAG_W + NUM_PORT + ENQ_W;
  localparam LINK_W = ADDR_W + DUE_TAG_W;

  input wire clk;
  input wire rst_n;
  input wire [TIME_W-1:0] time_ns;
  input wire [EPOCH_W-1:0] epoch;
  input wire [NUM_DELAY_CLASS*DELAY_W-1:0] cfg_delay_ns;
  input wire sta_out_valid;
  input wire [NUM_PORT-1:0] sta_out_dest;
  input wire [ENQ_W-1:0] sta_out_entry;
  input wire sta_out_delayed;
  input wire [DELAY_CLASS_W-1:0] sta_out_delay_class;
  input wire [STAMP_W-1:0] sta_out_stamp;
  output wire imm_valid;
  output wire [NUM_PORT-1:0] imm_dest;
  output wire [ENQ_W-1:0] imm_entry;
  input wire move_ready;
  output reg move_valid;
  output wire [NUM_PORT-1:0] move_dest;
  output wire [ENQ_W-1:0] move_entry;
  output wire [DUE_W-1:0] move_due;
  output wire [EPOCH_W-1:0] move_epoch;

  wire [DUE_W-1:0] now_ns;

  assign now_ns = time_ns[DUE_W-1:0];

  // per-fifo lists
  reg [ADDR_W-1:0] head_addr[0:NUM_FIFO-1];
  reg [ADDR_W-1:0] tail_addr[0:NUM_FIFO-1];
  reg [EPOCH_W-1:0] tail_epoch[0:NUM_FIFO-1];
  reg [SEQ_W-1:0] head_seq[0:NUM_FIFO-1];
  reg [NUM_FIFO-1:0] head_valid;
  reg [NUM_FIFO-1:0] head_pending;
  reg [DUE_W-1:0] head_due[0:NUM_FIFO-1];
  reg [EPOCH_W-1:0] head_epoch[0:NUM_FIFO-1];

  // arrival, first stage
  reg valid_s1;
  reg delayed_s1;
  reg [NUM_PORT-1:0] dest_s1;
  reg [ENQ_W-1:0] entry_s1;
  reg [FIFO_W-1:0] fifo_s1;
  reg source_ok_s1;
  reg [DUE_W-1:0] stamp_s1;
  reg [EPOCH_W-1:0] stamp_epoch_s1;
  reg [DUE_W-1:0] delay_s1;
  wire [PORT_W-1:0] source_s0;
  wire [DELAY_W-1:0] delay_s0;

  assign source_s0 = sta_out_entry[ENQ_SRC_LSB+:PORT_W];
  assign delay_s0  = cfg_delay_ns[sta_out_delay_class*DELAY_W+:DELAY_W];

  // due times are compared modulo 2^18 ns, far beyond the longest delay
  wire unused_high_bits;

  assign unused_high_bits = ^{time_ns[TIME_W-1:DUE_W], sta_out_stamp[TIME_W-1:DUE_W], delay_s0[DELAY_W-1:DUE_W]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      delayed_s1 <= 1'b0;
      dest_s1 <= {NUM_PORT{1'b0}};
      entry_s1 <= {ENQ_W{1'b0}};
      fifo_s1 <= {FIFO_W{1'b0}};
      source_ok_s1 <= 1'b0;
      stamp_s1 <= {DUE_W{1'b0}};
      stamp_epoch_s1 <= {EPOCH_W{1'b0}};
      delay_s1 <= {DUE_W{1'b0}};
    end else begin
      valid_s1 <= sta_out_valid;
      if (sta_out_valid) begin
        delayed_s1 <= sta_out_delayed;
        dest_s1 <= sta_out_dest;
        entry_s1 <= sta_out_entry;
        fifo_s1 <= {source_s0, sta_out_delay_class};
        source_ok_s1 <= (source_s0 < NUM_PORT);
        stamp_s1 <= sta_out_stamp[STAMP_NS_LSB+:DUE_W];
        stamp_epoch_s1 <= sta_out_stamp[STAMP_EPOCH_LSB+:EPOCH_W];
        delay_s1 <= delay_s0[DUE_W-1:0];
      end
    end
  end

  // arrival, second stage: due time, then a free entry or release at once
  reg valid_s2;
  reg hold_s2;
  reg [NUM_PORT-1:0] dest_s2;
  reg [ENQ_W-1:0] entry_s2;
  reg [FIFO_W-1:0] fifo_s2;
  reg [DUE_TAG_W-1:0] tag_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      hold_s2  <= 1'b0;
      dest_s2  <= {NUM_PORT{1'b0}};
      entry_s2 <= {ENQ_W{1'b0}};
      fifo_s2  <= {FIFO_W{1'b0}};
      tag_s2   <= {DUE_TAG_W{1'b0}};
    end else begin
      valid_s2 <= valid_s1;
      hold_s2  <= valid_s1 && delayed_s1 && source_ok_s1 && (stamp_epoch_s1 == epoch);
      if (valid_s1) begin
        dest_s2  <= dest_s1;
        entry_s2 <= entry_s1;
        fifo_s2  <= fifo_s1;
        tag_s2   <= {stamp_epoch_s1, stamp_s1 + delay_s1};
      end
    end
  end

  // free entries: never used ones first, then those returned by the mover
  reg [FREE_COUNT_W-1:0] fresh;
  wire fresh_left;
  wire recycled_valid;
  wire [ADDR_W-1:0] recycled_addr;
  wire [FREE_COUNT_W-1:0] recycled_count;
  wire store_s2;
  wire full_s2;
  wire [ADDR_W-1:0] addr_s2;
  wire [ADDR_W-1:0] tail_s2;
  wire empty_s2;
  wire take;
  wire [ADDR_W-1:0] take_addr;

  assign fresh_left = !fresh[ADDR_W];
  assign full_s2 = !fresh_left && !recycled_valid;
  assign store_s2 = valid_s2 && hold_s2 && !full_s2;
  assign addr_s2 = fresh_left ? fresh[ADDR_W-1:0] : recycled_addr;

  cvy_rel_fifo #(
      .DEPTH(NUM_ENTRY),
      .WIDTH(ADDR_W)
  ) u_free (
      .clk(clk),
      .rst_n(rst_n),
      .push(take),
      .push_data(take_addr),
      .pop(store_s2 && !fresh_left),
      .head_valid(recycled_valid),
      .head_data(recycled_addr),
      .count(recycled_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh <= {FREE_COUNT_W{1'b0}};
    end else if (store_s2 && fresh_left) begin
      fresh <= fresh + 1'b1;
    end
  end

  // a fifo is empty without a head, or when its pending head was its tail
  assign tail_s2 = tail_addr[fifo_s2];
  assign empty_s2 = !head_valid[fifo_s2] || (head_pending[fifo_s2] && (tail_s2 == head_addr[fifo_s2]));

  assign imm_valid = valid_s2 && !store_s2;
  assign imm_dest = dest_s2;
  assign imm_entry = entry_s2;

  // entries, and per entry the address and due tag of the next one
  wire [STORE_W-1:0] entry_rd_data;
  wire [LINK_W-1:0] link_rd_data;
  wire link_write;

  assign link_write = store_s2 && !empty_s2;

  cvy_ram_tp #(
      .DEPTH(NUM_ENTRY),
      .WIDTH(STORE_W)
  ) u_entry_ram (
      .clk(clk),
      .rd_en(take),
      .rd_addr(take_addr),
      .rd_data(entry_rd_data),
      .wr_en(store_s2),
      .wr_addr(addr_s2),
      .wr_data({tag_s2, dest_s2, entry_s2})
  );

  cvy_ram_tp #(
      .DEPTH(NUM_ENTRY),
      .WIDTH(LINK_W)
  ) u_link_ram (
      .clk(clk),
      .rd_en(take),
      .rd_addr(take_addr),
      .rd_data(link_rd_data),
      .wr_en(link_write),
      .wr_addr(tail_s2),
      .wr_data({addr_s2, tag_s2})
  );

  // a link read in the cycle of its own write returns old data, so the
  // last link write is kept for the chain that reads it one cycle later
  reg last_link;
  reg [ADDR_W-1:0] last_link_addr;
  reg [LINK_W-1:0] last_link_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_link <= 1'b0;
      last_link_addr <= {ADDR_W{1'b0}};
      last_link_data <= {LINK_W{1'b0}};
    end else begin
      last_link <= link_write;
      last_link_addr <= tail_s2;
      last_link_data <= {addr_s2, tag_s2};
    end
  end

  // leaf keys: ns to due, clamped to the key range and zero once due. The
  // lowest bit sorts a pending head behind a ready one of the same due.
  reg [NUM_FIFO*ORDER_W-1:0] leaf_key;
  reg [NUM_FIFO*LEAF_W-1:0] leaf_data;
  integer fifo;
  genvar leaf;

  generate
    for (leaf = 0; leaf < NUM_FIFO; leaf = leaf + 1) begin : g_leaf
      wire [  DUE_W-1:0] to_due;
      reg  [ORDER_W-2:0] key;

      assign to_due = head_due[leaf] - now_ns;

      always @(*) begin
        if (head_epoch[leaf] != epoch && tail_epoch[leaf] == epoch) begin
          key = BLOCKED_NS;
        end else if (head_epoch[leaf] != epoch) begin
          key = FLUSH_NS;
        end else if (to_due[DUE_W-1]) begin
          key = {(ORDER_W - 1) {1'b0}};
        end else if (to_due[DUE_W-2:ORDER_W-1] != {(DUE_W - ORDER_W) {1'b0}}) begin
          key = {(ORDER_W - 1) {1'b1}};
        end else begin
          key = to_due[ORDER_W-2:0];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          leaf_key[leaf*ORDER_W+:ORDER_W] <= KEY_NONE;
          leaf_data[leaf*LEAF_W+:LEAF_W]  <= {LEAF_W{1'b0}};
        end else begin
          leaf_key[leaf*ORDER_W+:ORDER_W] <= head_valid[leaf] ? {key, head_pending[leaf]} : KEY_NONE;
          leaf_data[leaf*LEAF_W+:LEAF_W] <= {head_seq[leaf], head_epoch[leaf], head_due[leaf]};
        end
      end
    end
  endgenerate

  // smallest due among the heads
  wire [ORDER_W-1:0] min_key;
  wire [7:0] min_index;
  wire [LEAF_W-1:0] min_data;
  wire [FIFO_W-1:0] min_fifo;

  cvy_rel_tree #(
      .LEAVES(NUM_FIFO),
      .KEY_W (ORDER_W),
      .DATA_W(LEAF_W)
  ) u_tree (
      .clk(clk),
      .rst_n(rst_n),
      .leaf_key(leaf_key),
      .leaf_data(leaf_data),
      .min_key(min_key),
      .min_index(min_index),
      .min_data(min_data)
  );

  assign min_fifo = min_index[FIFO_W-1:0];

  // mover: a tree result counts only while its fifo still shows the same
  // head (same sequence number), and a fifo whose next head is being read
  // shows its last due as a lower bound so that no result can overtake it
  reg chain;
  reg [FIFO_W-1:0] chain_fifo;
  reg [ADDR_W-1:0] chain_addr;
  reg [DUE_TAG_W-1:0] chain_tag;
  wire tree_take;
  wire chain_take;
  wire chain_end;
  wire [LINK_W-1:0] next_link;
  wire [ADDR_W-1:0] next_addr;
  wire [DUE_TAG_W-1:0] next_tag;
  wire next_present;
  wire next_flush;
  wire urgent;
  wire [FIFO_W-1:0] take_fifo;
  wire [DUE_TAG_W-1:0] take_tag;

  assign tree_take = !chain && move_ready && !min_key[0] && (min_key[ORDER_W-1:1] < WINDOW_NS) && (min_index < NUM_FIFO) &&
      head_valid[min_fifo] && !head_pending[min_fifo] &&
      (head_seq[min_fifo] == min_data[LEAF_W-1-:SEQ_W]);

  assign next_link = (last_link && last_link_addr == chain_addr) ? last_link_data : link_rd_data;
  assign {next_addr, next_tag} = next_link;
  assign next_present = (tail_addr[chain_fifo] != chain_addr);
  assign next_flush = (next_tag[DUE_TAG_W-1-:EPOCH_W] != epoch);
  // a flush chain yields as soon as the tree shows an entry due sooner
  assign urgent = !min_key[0] && (min_key[ORDER_W-1:1] < URGENT_NS);
  assign chain_take = chain && move_ready && next_present &&
      ((next_flush && !urgent) || (!next_flush && next_tag == chain_tag));
  assign chain_end = chain && !chain_take;

  assign take = tree_take || chain_take;
  assign take_fifo = chain ? chain_fifo : min_fifo;
  assign take_addr = chain ? next_addr : head_addr[min_fifo];
  assign take_tag = chain ? next_tag : min_data[DUE_TAG_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain <= 1'b0;
      chain_fifo <= {FIFO_W{1'b0}};
      chain_addr <= {ADDR_W{1'b0}};
      chain_tag <= {DUE_TAG_W{1'b0}};
      move_valid <= 1'b0;
    end else begin
      chain <= take;
      move_valid <= take;
      if (take) begin
        chain_fifo <= take_fifo;
        chain_addr <= take_addr;
        chain_tag  <= take_tag;
      end
    end
  end

  assign {move_epoch, move_due, move_dest, move_entry} = entry_rd_data;

  // per-fifo heads
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid   <= {NUM_FIFO{1'b0}};
      head_pending <= {NUM_FIFO{1'b0}};
      for (fifo = 0; fifo < NUM_FIFO; fifo = fifo + 1) begin
        head_addr[fifo]  <= {ADDR_W{1'b0}};
        tail_addr[fifo]  <= {ADDR_W{1'b0}};
        tail_epoch[fifo] <= {EPOCH_W{1'b0}};
        head_seq[fifo]   <= {SEQ_W{1'b0}};
        head_due[fifo]   <= {DUE_W{1'b0}};
        head_epoch[fifo] <= {EPOCH_W{1'b0}};
      end
    end else begin
      if (take) begin
        head_pending[take_fifo] <= 1'b1;
        head_addr[take_fifo] <= take_addr;
        head_seq[take_fifo] <= head_seq[take_fifo] + 1'b1;
        {head_epoch[take_fifo], head_due[take_fifo]} <= take_tag;
      end

      if (chain_end) begin
        head_pending[chain_fifo] <= 1'b0;
        head_valid[chain_fifo] <= next_present;
        head_addr[chain_fifo] <= next_addr;
        {head_epoch[chain_fifo], head_due[chain_fifo]} <= next_tag;
      end

      if (store_s2) begin
        tail_addr[fifo_s2]  <= addr_s2;
        tail_epoch[fifo_s2] <= tag_s2[DUE_TAG_W-1-:EPOCH_W];
      end

      // an arrival into an empty fifo is its head at once
      if (store_s2 && empty_s2) begin
        head_valid[fifo_s2] <= 1'b1;
        head_pending[fifo_s2] <= 1'b0;
        head_addr[fifo_s2] <= addr_s2;
        head_seq[fifo_s2] <= head_seq[fifo_s2] + 1'b1;
        {head_epoch[fifo_s2], head_due[fifo_s2]} <= tag_s2;
      end
    end
  end

  wire unused_free_count;

  assign unused_free_count = ^recycled_count;

endmodule
