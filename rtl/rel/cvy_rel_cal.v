module cvy_rel_cal (
    clk,
    rst_n,
    now_ns,
    now_epoch,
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
  localparam NUM_SLOT = 1 << FIFO_W;
  localparam NUM_ENTRY = 4096;
  localparam ADDR_W = 12;
  localparam SEQ_W = 4;
  localparam DUE_W = 18;
  localparam ORDER_W = 10;
  localparam HALF_W = ORDER_W - 1;
  localparam [ORDER_W-1:0] KEY_NONE = {ORDER_W{1'b1}};
  // look-ahead in ns, longer than the 128 moves that can fall due together
  // plus the tree depth, and shorter than the 500 ns minimum delay
  localparam [HALF_W-1:0] WINDOW_NS = 9'd320;
  // entries of an earlier epoch sort as if due in this many ns, so that
  // a long flush does not hold back entries that fall due meanwhile; a
  // fifo with entries of the new epoch behind them is flushed sooner, and
  // a flush chain gives way to entries due within URGENT_NS
  localparam [HALF_W-1:0] FLUSH_NS = 9'd64;
  localparam [HALF_W-1:0] BLOCKED_NS = 9'd32;
  localparam [HALF_W-1:0] URGENT_NS = 9'd32;
  localparam DUE_TAG_W = DUE_W + EPOCH_W;
  localparam STORE_W = DUE_TAG_W + NUM_PORT + ENQ_W;
  localparam LINK_W = ADDR_W + DUE_TAG_W;

  input wire clk;
  input wire rst_n;
  input wire [DUE_W-1:0] now_ns;
  input wire [EPOCH_W-1:0] now_epoch;
  input wire [EPOCH_W-1:0] epoch;
  input wire [NUM_DELAY_CLASS*DELAY_W-1:0] cfg_delay_ns;
  input wire sta_out_valid;
  input wire [NUM_PORT-1:0] sta_out_dest;
  input wire [ENQ_W-1:0] sta_out_entry;
  input wire sta_out_delayed;
  input wire [DELAY_CLASS_W-1:0] sta_out_delay_class;
  input wire [STAMP_W-1:0] sta_out_stamp;
  output reg imm_valid;
  output wire [NUM_PORT-1:0] imm_dest;
  output wire [ENQ_W-1:0] imm_entry;
  input wire move_ready;
  output reg move_valid;
  output wire [NUM_PORT-1:0] move_dest;
  output wire [ENQ_W-1:0] move_entry;
  output wire [DUE_W-1:0] move_due;
  output wire [EPOCH_W-1:0] move_epoch;

  // per-fifo lists over the whole fifo number range, unused numbers empty
  wire [NUM_SLOT-1:0] head_valid;
  wire [NUM_SLOT-1:0] valid_next;
  wire [NUM_SLOT*ADDR_W-1:0] head_addr;
  wire [NUM_SLOT*SEQ_W-1:0] head_seq;
  wire [NUM_SLOT*DUE_TAG_W-1:0] head_tag;
  wire [NUM_SLOT*ADDR_W-1:0] tail_addr;

  // mover state
  reg chain;
  reg [FIFO_W-1:0] chain_fifo;
  reg [NUM_PORT-1:0] chain_source_hot;
  reg [NUM_DELAY_CLASS-1:0] chain_class_hot;
  reg [ADDR_W-1:0] chain_addr;
  reg [DUE_TAG_W-1:0] chain_tag;
  reg chain_more;
  reg chain_link;
  reg last_link;
  reg [LINK_W-1:0] last_link_data;
  wire [NUM_PORT-1:0] chain_source_on;
  wire [ADDR_W-1:0] next_addr;
  wire [DUE_TAG_W-1:0] next_tag;
  wire next_present;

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

  assign unused_high_bits = ^{sta_out_stamp[TIME_W-1:DUE_W], delay_s0[DELAY_W-1:DUE_W]};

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

  // Arrival, second stage: a free entry, or release at once. The store, and
  // whether it starts an empty fifo, are decided in the first stage. The
  // tail is read there too, with a store of this stage into the same fifo
  // forwarded.
  reg valid_s2;
  reg hold_s2;
  reg store_s2;
  reg empty_s2;
  reg [NUM_PORT-1:0] dest_s2;
  reg [ENQ_W-1:0] entry_s2;
  reg [FIFO_W-1:0] fifo_s2;
  reg [DUE_TAG_W-1:0] tag_s2;
  reg [ADDR_W-1:0] tail_s2;
  wire hold_s1;
  wire store_s1;
  wire full_s2;
  wire [ADDR_W-1:0] addr_s2;
  wire free_next;

  assign hold_s1  = valid_s1 && delayed_s1 && source_ok_s1 && (stamp_epoch_s1 == epoch);
  assign store_s1 = hold_s1 && free_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      hold_s2 <= 1'b0;
      store_s2 <= 1'b0;
      empty_s2 <= 1'b0;
      imm_valid <= 1'b0;
      dest_s2 <= {NUM_PORT{1'b0}};
      entry_s2 <= {ENQ_W{1'b0}};
      fifo_s2 <= {FIFO_W{1'b0}};
      tag_s2 <= {DUE_TAG_W{1'b0}};
      tail_s2 <= {ADDR_W{1'b0}};
    end else begin
      valid_s2  <= valid_s1;
      hold_s2   <= hold_s1;
      store_s2  <= store_s1;
      empty_s2  <= !valid_next[fifo_s1];
      imm_valid <= valid_s1 && !store_s1;
      if (valid_s1) begin
        dest_s2  <= dest_s1;
        entry_s2 <= entry_s1;
        fifo_s2  <= fifo_s1;
        tag_s2   <= {stamp_epoch_s1, stamp_s1 + delay_s1};
      end
      if (store_s2 && fifo_s2 == fifo_s1) begin
        tail_s2 <= addr_s2;
      end else begin
        tail_s2 <= tail_addr[fifo_s1*ADDR_W+:ADDR_W];
      end
    end
  end

  assign imm_dest  = dest_s2;
  assign imm_entry = entry_s2;

  // an entry is given back when its words are read
  wire free_valid;

  cvy_rel_free #(
      .NUM_ENTRY(NUM_ENTRY)
  ) u_free (
      .clk(clk),
      .rst_n(rst_n),
      .give(chain),
      .give_addr(chain_addr),
      .take(store_s2),
      .free_valid(free_valid),
      .free_addr(addr_s2),
      .free_next(free_next)
  );

  assign full_s2 = !free_valid;

  // entries, and per entry the address and due tag of the next one
  wire [STORE_W-1:0] entry_rd_data;
  wire [LINK_W-1:0] link_rd_data;
  wire link_write;
  wire read_en;
  wire [ADDR_W-1:0] take_addr;

  // an arrival links behind the tail of a fifo with a head, even when the
  // mover has just taken that tail
  assign link_write = store_s2 && !empty_s2;

  // the entry is read a cycle after its link, from a register
  cvy_ram_tp #(
      .DEPTH(NUM_ENTRY),
      .WIDTH(STORE_W)
  ) u_entry_ram (
      .clk(clk),
      .rd_en(chain),
      .rd_addr(chain_addr),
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
      .rd_en(read_en),
      .rd_addr(take_addr),
      .rd_data(link_rd_data),
      .wr_en(link_write),
      .wr_addr(tail_s2),
      .wr_data({addr_s2, tag_s2})
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_link_data <= {LINK_W{1'b0}};
    end else begin
      last_link_data <= {addr_s2, tag_s2};
    end
  end

  // The link of the entry under the mover is written in this cycle, was
  // written in the last one (a read in the cycle of the write returns old
  // data), or is read from the array. Which, and whether the entry is the
  // tail of its fifo, are found a cycle ahead.
  wire [LINK_W-1:0] next_link;
  wire link_now;

  assign link_now = chain && chain_link;
  assign next_link = link_now ? {addr_s2, tag_s2} : last_link ? last_link_data : link_rd_data;
  assign {next_addr, next_tag} = next_link;
  assign next_present = chain_more || link_now;

  // Heads and leaves. While the mover works on a fifo, the head follows the
  // link just read whatever the mover decides, so that no head write waits
  // for that decision, and the fifo stays pending until the chain ends. A
  // fifo under the mover always has a head, so an arrival never starts it.
  // The sequence number counts every head change.
  reg [NUM_FIFO*ORDER_W-1:0] leaf_key;
  reg [  NUM_FIFO*SEQ_W-1:0] leaf_seq;
  genvar fifo;

  generate
    for (fifo = 0; fifo < NUM_SLOT; fifo = fifo + 1) begin : g_fifo
      if (fifo < NUM_FIFO) begin : g_used
        localparam [FIFO_W-1:0] FIFO_ID = fifo;
        wire moving;
        wire arrival_s1;
        reg stored_s2;
        reg started_s2;
        reg valid;
        reg [ADDR_W-1:0] addr;
        reg [DUE_TAG_W-1:0] tag;
        reg [SEQ_W-1:0] seq;
        reg [ADDR_W-1:0] tail;
        reg [EPOCH_W-1:0] tail_epoch;

        assign moving = chain_source_on[fifo/NUM_DELAY_CLASS] && chain_class_hot[fifo%NUM_DELAY_CLASS];
        assign arrival_s1 = store_s1 && (fifo_s1 == FIFO_ID);
        assign valid_next[fifo] = started_s2 || (moving ? next_present : valid);

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            stored_s2 <= 1'b0;
            started_s2 <= 1'b0;
            valid <= 1'b0;
            addr <= {ADDR_W{1'b0}};
            tag <= {DUE_TAG_W{1'b0}};
            seq <= {SEQ_W{1'b0}};
            tail <= {ADDR_W{1'b0}};
            tail_epoch <= {EPOCH_W{1'b0}};
          end else begin
            stored_s2 <= arrival_s1;
            started_s2 <= arrival_s1 && !valid_next[fifo];
            valid <= valid_next[fifo];

            if (started_s2) begin
              addr <= addr_s2;
              tag  <= tag_s2;
            end else if (moving && next_present) begin
              addr <= next_addr;
              tag  <= next_tag;
            end
            if (started_s2 || moving) begin
              seq <= seq + 1'b1;
            end

            if (stored_s2) begin
              tail <= addr_s2;
              tail_epoch <= tag_s2[DUE_TAG_W-1-:EPOCH_W];
            end
          end
        end

        assign head_valid[fifo] = valid;
        assign head_addr[fifo*ADDR_W+:ADDR_W] = addr;
        assign head_seq[fifo*SEQ_W+:SEQ_W] = seq;
        assign head_tag[fifo*DUE_TAG_W+:DUE_TAG_W] = tag;
        assign tail_addr[fifo*ADDR_W+:ADDR_W] = tail;

        // Leaf key: ns to due, clamped to the key range and zero once due,
        // from two short subtractions. The lowest bit sorts a pending head
        // behind a ready one of the same due.
        wire [DUE_W-1:0] due;
        wire [EPOCH_W-1:0] due_epoch;
        wire [HALF_W:0] low;
        wire [HALF_W-1:0] high;
        wire borrow;
        wire high_zero;
        wire passed;
        wire far;
        reg [HALF_W-1:0] key;

        assign {due_epoch, due} = tag;
        assign low = {1'b0, due[HALF_W-1:0]} - {1'b0, now_ns[HALF_W-1:0]};
        assign high = due[DUE_W-1:HALF_W] - now_ns[DUE_W-1:HALF_W];
        assign borrow = low[HALF_W];
        assign high_zero = (high == {HALF_W{1'b0}});

        // upper half less the borrow: negative, or above zero
        assign passed = borrow ? ((high[HALF_W-1] && high[HALF_W-2:0] != {(HALF_W - 1) {1'b0}}) || high_zero) :
            high[HALF_W-1];
        assign far = borrow ? ((!high[HALF_W-1] && high[HALF_W-2:1] != {(HALF_W - 2) {1'b0}}) ||
                               (high == {1'b1, {(HALF_W - 1) {1'b0}}})) :
            (!high[HALF_W-1] && !high_zero);

        always @(*) begin
          if (due_epoch != now_epoch && tail_epoch == now_epoch) begin
            key = BLOCKED_NS;
          end else if (due_epoch != now_epoch) begin
            key = FLUSH_NS;
          end else if (passed) begin
            key = {HALF_W{1'b0}};
          end else if (far) begin
            key = {HALF_W{1'b1}};
          end else begin
            key = low[HALF_W-1:0];
          end
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            leaf_key[fifo*ORDER_W+:ORDER_W] <= KEY_NONE;
            leaf_seq[fifo*SEQ_W+:SEQ_W] <= {SEQ_W{1'b0}};
          end else begin
            leaf_key[fifo*ORDER_W+:ORDER_W] <= valid ? {key, moving} : KEY_NONE;
            leaf_seq[fifo*SEQ_W+:SEQ_W] <= seq;
          end
        end
      end else begin : g_unused
        assign head_valid[fifo] = 1'b0;
        assign valid_next[fifo] = 1'b0;
        assign head_addr[fifo*ADDR_W+:ADDR_W] = {ADDR_W{1'b0}};
        assign head_seq[fifo*SEQ_W+:SEQ_W] = {SEQ_W{1'b0}};
        assign head_tag[fifo*DUE_TAG_W+:DUE_TAG_W] = {DUE_TAG_W{1'b0}};
        assign tail_addr[fifo*ADDR_W+:ADDR_W] = {ADDR_W{1'b0}};
      end
    end
  endgenerate

  // smallest due among the heads
  wire [ORDER_W-1:0] min_key;
  wire [ FIFO_W-1:0] min_fifo;
  wire [  SEQ_W-1:0] min_seq;

  cvy_rel_tree #(
      .LEAVES(NUM_FIFO),
      .KEY_W (ORDER_W),
      .DATA_W(SEQ_W)
  ) u_tree (
      .clk(clk),
      .rst_n(rst_n),
      .leaf_key(leaf_key),
      .leaf_data(leaf_seq),
      .min_key(min_key),
      .min_index(min_fifo),
      .min_data(min_seq)
  );

  // Mover. A tree result counts only while its fifo still shows the same
  // head (same sequence number). The head's address and tag are read at
  // the result, so the tree carries only the sequence number.
  wire in_window;
  wire tree_take;
  wire next_flush;
  wire urgent;
  wire chain_take;
  wire take;
  wire [FIFO_W-1:0] take_fifo;
  wire [ADDR_W-1:0] tree_addr;
  wire [DUE_TAG_W-1:0] take_tag;

  assign in_window = !min_key[0] && (min_key[ORDER_W-1:1] < WINDOW_NS);
  assign tree_take = !chain && move_ready && in_window && (min_fifo < NUM_FIFO) &&
      head_valid[min_fifo] && (head_seq[min_fifo*SEQ_W+:SEQ_W] == min_seq);

  // a flush chain yields as soon as the tree shows an entry due sooner
  assign next_flush = (next_tag[DUE_TAG_W-1-:EPOCH_W] != now_epoch);
  assign urgent = !min_key[0] && (min_key[ORDER_W-1:1] < URGENT_NS);
  assign chain_take = chain && move_ready && next_present &&
      ((next_flush && !urgent) || (!next_flush && next_tag == chain_tag));

  assign take = tree_take || chain_take;
  assign take_fifo = chain ? chain_fifo : min_fifo;
  assign tree_addr = head_addr[min_fifo*ADDR_W+:ADDR_W];
  assign take_addr = chain ? next_addr : tree_addr;
  assign take_tag = chain ? next_tag : head_tag[min_fifo*DUE_TAG_W+:DUE_TAG_W];
  assign read_en = chain ? next_present : in_window;

  // The next cycle's view of the chain: the tail of the fifo taken from,
  // after this cycle's arrival, and the arrival stage's fifo. The chain and
  // the tree case are formed apart, because the address taken carries the
  // load of the array. A link write at the address taken is one of the
  // same fifo, because only entries in the lists have a link written.
  wire [ADDR_W-1:0] chain_tail;
  wire [ADDR_W-1:0] tree_tail;
  wire [FIFO_W-1:0] fifo_next_s2;
  wire take_is_tail;
  wire take_in_s2;
  wire next_last_link;

  assign chain_tail = (store_s2 && fifo_s2 == chain_fifo) ? addr_s2 : tail_addr[chain_fifo*ADDR_W+:ADDR_W];
  assign tree_tail = (store_s2 && fifo_s2 == min_fifo) ? addr_s2 : tail_addr[min_fifo*ADDR_W+:ADDR_W];
  assign fifo_next_s2 = valid_s1 ? fifo_s1 : fifo_s2;
  assign take_is_tail = chain ? (chain_tail == next_addr) : (tree_tail == tree_addr);
  assign take_in_s2 = chain ? (fifo_next_s2 == chain_fifo) : (fifo_next_s2 == min_fifo);
  // a head that the tree gives is written only as its fifo's single entry
  assign next_last_link = link_write && (chain ? (tail_s2 == next_addr) :
      ((fifo_s2 == min_fifo) && (tail_addr[min_fifo*ADDR_W+:ADDR_W] == tree_addr)));

  // the fifo under the mover, one-hot as source and class
  wire [NUM_PORT-1:0] source_hot;
  wire [NUM_DELAY_CLASS-1:0] class_hot;
  genvar source;
  genvar class_index;

  generate
    for (source = 0; source < NUM_PORT; source = source + 1) begin : g_source_hot
      localparam [PORT_W-1:0] SOURCE_ID = source;

      assign source_hot[source] = (take_fifo[FIFO_W-1:DELAY_CLASS_W] == SOURCE_ID);
      assign chain_source_on[source] = chain && chain_source_hot[source];
    end

    for (
        class_index = 0; class_index < NUM_DELAY_CLASS; class_index = class_index + 1
    ) begin : g_class_hot
      localparam [DELAY_CLASS_W-1:0] CLASS_ID = class_index;

      assign class_hot[class_index] = (take_fifo[DELAY_CLASS_W-1:0] == CLASS_ID);
    end
  endgenerate

  // the chain registers follow every cycle and count only while chain is set
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain <= 1'b0;
      chain_fifo <= {FIFO_W{1'b0}};
      chain_source_hot <= {NUM_PORT{1'b0}};
      chain_class_hot <= {NUM_DELAY_CLASS{1'b0}};
      chain_addr <= {ADDR_W{1'b0}};
      chain_tag <= {DUE_TAG_W{1'b0}};
      chain_more <= 1'b0;
      chain_link <= 1'b0;
      last_link <= 1'b0;
      move_valid <= 1'b0;
    end else begin
      chain <= take;
      chain_fifo <= take_fifo;
      chain_source_hot <= source_hot;
      chain_class_hot <= class_hot;
      chain_addr <= take_addr;
      chain_tag <= take_tag;
      chain_more <= !take_is_tail;
      chain_link <= store_s1 && take_in_s2 && take_is_tail;
      last_link <= next_last_link;
      move_valid <= chain;
    end
  end

  assign {move_epoch, move_due, move_dest, move_entry} = entry_rd_data;

endmodule
