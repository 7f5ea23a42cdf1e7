module cvy_rel_group (
    clk,
    rst_n,
    now_ns,
    now_epoch,
    free_valid,
    arrival_fifo,
    store,
    store_fifo,
    store_tag,
    store_dest,
    store_entry,
    move_ready,
    move_valid,
    move_tag,
    move_dest,
    move_entry
);

  `include "cvy_defs.vh"

  parameter NUM_ENTRY = 1024;
  parameter NUM_FIFO = 40;

  localparam FIFO_W = $clog2(NUM_FIFO);
  localparam ADDR_W = $clog2(NUM_ENTRY);
  localparam COUNT_W = ADDR_W + 1;
  localparam DUE_W = 18;
  localparam DUE_TAG_W = DUE_W + EPOCH_W;
  localparam STORE_W = DUE_TAG_W + NUM_PORT + ENQ_W;
  localparam LINK_W = ADDR_W + DUE_TAG_W;
  localparam NS_W = 10;
  localparam LEAF_KEY_W = NS_W + 1;
  localparam [LEAF_KEY_W-1:0] KEY_NONE = {LEAF_KEY_W{1'b1}};
  localparam [NS_W-1:0] WINDOW_NS = 10'd128;
  localparam [NS_W-1:0] URGENT_NS = 10'd48;
  // cycles from a head write to a tree result that shows it, and one more
  localparam TREE_STAGES = ($clog2(NUM_FIFO) + 1) / 2;
  localparam SETTLE = TREE_STAGES + 2;
  localparam SETTLE_W = 3;

  input wire clk;
  input wire rst_n;
  input wire [DUE_W-1:0] now_ns;
  input wire [EPOCH_W-1:0] now_epoch;
  output wire free_valid;
  input wire [FIFO_W-1:0] arrival_fifo;
  input wire store;
  input wire [FIFO_W-1:0] store_fifo;
  input wire [DUE_TAG_W-1:0] store_tag;
  input wire [NUM_PORT-1:0] store_dest;
  input wire [ENQ_W-1:0] store_entry;
  input wire move_ready;
  output reg move_valid;
  output reg [DUE_TAG_W-1:0] move_tag;
  output reg [NUM_PORT-1:0] move_dest;
  output reg [ENQ_W-1:0] move_entry;

  // calendar fifo registers
  reg [COUNT_W-1:0] count[0:NUM_FIFO-1];
  reg [ADDR_W-1:0] head_addr[0:NUM_FIFO-1];
  reg [DUE_TAG_W-1:0] head_tag[0:NUM_FIFO-1];
  reg [ADDR_W-1:0] tail_addr[0:NUM_FIFO-1];

  // mover state: pick, issue, chain end
  reg pick_valid;
  reg pick_urgent;
  reg [FIFO_W-1:0] pick_fifo;
  reg [ADDR_W-1:0] pick_addr;
  reg [DUE_TAG_W-1:0] pick_tag;
  reg issue_valid;
  reg [FIFO_W-1:0] issue_fifo;
  reg [ADDR_W-1:0] issue_addr;
  reg [DUE_TAG_W-1:0] issue_tag;
  reg end_valid;
  reg [FIFO_W-1:0] end_fifo;
  // the same fifo numbers one-hot, for the masks of fifos under the mover
  reg [NUM_FIFO-1:0] pick_hot;
  reg [NUM_FIFO-1:0] issue_hot;
  reg [NUM_FIFO-1:0] end_hot;
  reg [ADDR_W-1:0] end_addr;
  reg [DUE_TAG_W-1:0] end_tag;

  wire [NUM_FIFO-1:0] owned;
  wire [NUM_FIFO-1:0] filled;
  wire [NUM_FIFO-1:0] settled;
  wire [NUM_FIFO-1:0] several;
  wire [NUM_FIFO*COUNT_W-1:0] fifo_count;
  wire [NUM_FIFO*ADDR_W-1:0] fifo_head_addr;
  wire [NUM_FIFO*DUE_TAG_W-1:0] fifo_head_tag;

  // free entries: never used ones first, then those given back
  reg [COUNT_W-1:0] fresh;
  wire fresh_left;
  wire recycled_valid;
  wire [ADDR_W-1:0] recycled_addr;
  wire [COUNT_W-1:0] recycled_count;
  wire [ADDR_W-1:0] store_addr;

  assign fresh_left = !fresh[ADDR_W];
  assign free_valid = fresh_left || recycled_valid;
  assign store_addr = fresh_left ? fresh[ADDR_W-1:0] : recycled_addr;

  cvy_rel_fifo #(
      .DEPTH(NUM_ENTRY),
      .WIDTH(ADDR_W)
  ) u_free (
      .clk(clk),
      .rst_n(rst_n),
      .push(issue_valid),
      .push_data(issue_addr),
      .pop(store && !fresh_left),
      .head_valid(recycled_valid),
      .head_data(recycled_addr),
      .count(recycled_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh <= {COUNT_W{1'b0}};
    end else if (store && fresh_left) begin
      fresh <= fresh + 1'b1;
    end
  end

  // An arrival sees its fifo's count less the entry that the mover moves in
  // this cycle, so it either links behind an entry that stays or becomes
  // the head. Count and tail are read a stage ahead, with this cycle's
  // changes applied.
  wire [NUM_FIFO*COUNT_W-1:0] count_next;
  reg arrival_empty;
  reg arrival_single;
  reg [ADDR_W-1:0] arrival_tail;
  reg retire_store;
  wire store_first;
  wire link_write;
  wire [ADDR_W-1:0] link_addr;

  // Only a count of zero or one matters to the arrival. Both are found for
  // each of the three sums that the late store and retire pick from, with
  // compares of the count instead of an adder after it.
  wire [COUNT_W-1:0] arrival_base;
  wire arrival_stored;
  wire arrival_retired;
  wire base_zero;
  wire base_one;
  wire base_two;
  wire base_full;

  assign arrival_base = count[arrival_fifo];
  assign base_zero = (arrival_base == {COUNT_W{1'b0}});
  assign base_one = (arrival_base == {{(COUNT_W - 1) {1'b0}}, 1'b1});
  assign base_two = (arrival_base == {{(COUNT_W - 2) {1'b0}}, 2'b10});
  assign base_full = (arrival_base == {COUNT_W{1'b1}});
  assign arrival_stored = store && (store_fifo == arrival_fifo);
  assign arrival_retired = issue_valid && issue_hot[arrival_fifo];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_empty  <= 1'b1;
      arrival_single <= 1'b0;
      arrival_tail   <= {ADDR_W{1'b0}};
    end else begin
      if (arrival_stored && !arrival_retired) begin
        arrival_empty  <= base_full;
        arrival_single <= base_zero;
      end else if (arrival_retired && !arrival_stored) begin
        arrival_empty  <= base_one;
        arrival_single <= base_two;
      end else begin
        arrival_empty  <= base_zero;
        arrival_single <= base_one;
      end
      if (arrival_stored) begin
        arrival_tail <= store_addr;
      end else begin
        arrival_tail <= tail_addr[arrival_fifo];
      end
    end
  end

  assign store_first = arrival_empty || (retire_store && arrival_single);
  assign link_write  = store && !store_first;
  assign link_addr   = arrival_tail;

  // entry and link arrays, read at the address the mover issues
  wire [ ADDR_W-1:0] read_addr;
  wire [STORE_W-1:0] entry_rd_data;
  wire [ LINK_W-1:0] link_rd_data;

  cvy_ram_tp #(
      .DEPTH(NUM_ENTRY),
      .WIDTH(STORE_W)
  ) u_entry_ram (
      .clk(clk),
      .rd_en(1'b1),
      .rd_addr(read_addr),
      .rd_data(entry_rd_data),
      .wr_en(store),
      .wr_addr(store_addr),
      .wr_data({store_tag, store_dest, store_entry})
  );

  cvy_ram_tp #(
      .DEPTH(NUM_ENTRY),
      .WIDTH(LINK_W)
  ) u_link_ram (
      .clk(clk),
      .rd_en(1'b1),
      .rd_addr(read_addr),
      .rd_data(link_rd_data),
      .wr_en(link_write),
      .wr_addr(link_addr),
      .wr_data({store_addr, store_tag})
  );

  // the array returns the old word when a link is written at the address
  // read in the same cycle, so that link is kept for the next cycle
  reg link_hit;
  reg [LINK_W-1:0] link_hit_data;

  // chain: the entry under the mover and the one behind it
  wire [ADDR_W-1:0] next_addr;
  wire [DUE_TAG_W-1:0] next_tag;
  wire more;
  wire issue_old;
  wire next_old;
  wire chain;
  wire stop;

  assign {next_addr, next_tag} = link_hit ? link_hit_data : link_rd_data;
  assign more = issue_valid && ((issue_hot & several) != {NUM_FIFO{1'b0}});
  assign issue_old = (issue_tag[DUE_TAG_W-1-:EPOCH_W] != now_epoch);
  assign next_old = (next_tag[DUE_TAG_W-1-:EPOCH_W] != now_epoch);
  assign chain = more && move_ready &&
      ((issue_old && next_old) ? !pick_urgent : (next_tag == issue_tag));
  assign stop = more && !chain;

  // the next entry is read whenever there is one, before the decision
  wire issue_pick;

  assign issue_pick = !more && pick_valid && move_ready;
  assign read_addr  = more ? next_addr : pick_addr;

  // the link write is compared with both read addresses before the late choice
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_hit <= 1'b0;
      link_hit_data <= {LINK_W{1'b0}};
    end else begin
      link_hit <= link_write && (more ? (link_addr == next_addr) : (link_addr == pick_addr));
      link_hit_data <= {store_addr, store_tag};
    end
  end

  // An arrival at s2 compares against the fifo issued in the same cycle.
  // The compare is made a cycle ahead against the s1 fifo, because the
  // head write enable that it drives does not fit the cycle otherwise.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_store <= 1'b0;
    end else begin
      retire_store <= (chain || issue_pick) && ((more ? issue_fifo : pick_fifo) == arrival_fifo);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid <= 1'b0;
      issue_fifo <= {FIFO_W{1'b0}};
      issue_hot <= {NUM_FIFO{1'b0}};
      end_hot <= {NUM_FIFO{1'b0}};
      issue_addr <= {ADDR_W{1'b0}};
      issue_tag <= {DUE_TAG_W{1'b0}};
      end_valid <= 1'b0;
      end_fifo <= {FIFO_W{1'b0}};
      end_addr <= {ADDR_W{1'b0}};
      end_tag <= {DUE_TAG_W{1'b0}};
    end else begin
      issue_valid <= chain || issue_pick;
      issue_addr  <= read_addr;
      if (more) begin
        issue_tag <= next_tag;
      end else begin
        issue_fifo <= pick_fifo;
        issue_hot  <= pick_hot;
        issue_tag  <= pick_tag;
      end
      end_valid <= stop;
      end_fifo  <= issue_fifo;
      end_hot   <= issue_hot;
      end_addr  <= next_addr;
      end_tag   <= next_tag;
    end
  end

  // moved entry, registered for the release fifos
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_valid <= 1'b0;
      move_tag   <= {DUE_TAG_W{1'b0}};
      move_dest  <= {NUM_PORT{1'b0}};
      move_entry <= {ENQ_W{1'b0}};
    end else begin
      move_valid <= issue_valid;
      {move_tag, move_dest, move_entry} <= entry_rd_data;
    end
  end

  // Per fifo: count, head, tail, and the leaf key. A fifo under the mover
  // keeps showing the due time it was taken at, marked in the lowest bit,
  // as a bound for the entries behind it. The tree then offers no head due
  // after them until the fifo's new head is in its leaf.
  reg [NUM_FIFO*LEAF_KEY_W-1:0] leaf_key;
  wire [NUM_FIFO-1:0] flush;
  genvar fifo;

  generate
    for (fifo = 0; fifo < NUM_FIFO; fifo = fifo + 1) begin : g_fifo
      localparam [FIFO_W-1:0] FIFO_ID = fifo;
      wire stored;
      wire retired;
      wire head_write;
      reg [SETTLE_W-1:0] settle;
      wire [NS_W:0] due_low;
      wire [DUE_W-NS_W-1:0] due_high;
      wire head_old;
      reg late;
      reg far;
      reg [NS_W-1:0] key;

      assign stored = store && (store_fifo == FIFO_ID);
      assign retired = issue_valid && issue_hot[fifo];
      assign owned[fifo] = (issue_valid && issue_hot[fifo]) || (end_valid && end_hot[fifo]) ||
          (pick_valid && pick_hot[fifo]);
      assign filled[fifo] = (count[fifo] != {COUNT_W{1'b0}});
      assign fifo_count[fifo*COUNT_W+:COUNT_W] = count[fifo];
      assign count_next[fifo*COUNT_W+:COUNT_W] =
          count[fifo] + {{ADDR_W{1'b0}}, stored} - {{ADDR_W{1'b0}}, retired};
      assign head_write = (stored && store_first) || (end_valid && end_hot[fifo]);
      assign settled[fifo] = (settle == SETTLE[SETTLE_W-1:0]);
      assign several[fifo] = (count[fifo][COUNT_W-1:1] != {(COUNT_W - 1) {1'b0}});
      assign fifo_head_addr[fifo*ADDR_W+:ADDR_W] = head_addr[fifo];
      assign fifo_head_tag[fifo*DUE_TAG_W+:DUE_TAG_W] = head_tag[fifo];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count[fifo] <= {COUNT_W{1'b0}};
          head_addr[fifo] <= {ADDR_W{1'b0}};
          head_tag[fifo] <= {DUE_TAG_W{1'b0}};
          tail_addr[fifo] <= {ADDR_W{1'b0}};
          settle <= {SETTLE_W{1'b0}};
        end else begin
          if (head_write) begin
            settle <= {SETTLE_W{1'b0}};
          end else if (!settled[fifo]) begin
            settle <= settle + 1'b1;
          end
          count[fifo] <= count_next[fifo*COUNT_W+:COUNT_W];
          if (stored) begin
            tail_addr[fifo] <= store_addr;
          end
          if (stored && store_first) begin
            head_addr[fifo] <= store_addr;
            head_tag[fifo]  <= store_tag;
          end else if (end_valid && end_hot[fifo]) begin
            head_addr[fifo] <= end_addr;
            head_tag[fifo]  <= end_tag;
          end
        end
      end

      assign head_old = (head_tag[fifo][DUE_TAG_W-1-:EPOCH_W] != now_epoch);
      assign flush[fifo] = filled[fifo] && head_old;

      // The time to due is formed in two parts, and the borrow of the low
      // part only selects between flags of the high part.
      assign due_low = {1'b0, head_tag[fifo][NS_W-1:0]} - {1'b0, now_ns[NS_W-1:0]};
      assign due_high = head_tag[fifo][DUE_W-1:NS_W] - now_ns[DUE_W-1:NS_W];

      always @(*) begin
        if (due_low[NS_W]) begin
          late = (due_high == {(DUE_W - NS_W) {1'b0}}) ||
              (due_high[DUE_W-NS_W-1] && due_high[DUE_W-NS_W-2:0] != {(DUE_W - NS_W - 1) {1'b0}});
          far = (due_high != {{(DUE_W - NS_W - 1) {1'b0}}, 1'b1});
        end else begin
          late = due_high[DUE_W-NS_W-1];
          far  = (due_high != {(DUE_W - NS_W) {1'b0}});
        end
        if (late) begin
          key = {NS_W{1'b0}};
        end else if (far) begin
          key = {NS_W{1'b1}};
        end else begin
          key = due_low[NS_W-1:0];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          leaf_key[fifo*LEAF_KEY_W+:LEAF_KEY_W] <= KEY_NONE;
        end else begin
          if (!filled[fifo] || head_old) begin
            leaf_key[fifo*LEAF_KEY_W+:LEAF_KEY_W] <= KEY_NONE;
          end else begin
            leaf_key[fifo*LEAF_KEY_W+:LEAF_KEY_W] <= {key, owned[fifo]};
          end
        end
      end
    end
  endgenerate

  // smallest key among the current heads
  wire [LEAF_KEY_W-1:0] min_key;
  wire [NS_W-1:0] min_ns;
  wire [FIFO_W-1:0] min_fifo;
  wire [NUM_FIFO-1:0] min_hot;

  cvy_rel_tree #(
      .LEAVES(NUM_FIFO),
      .KEY_W (LEAF_KEY_W)
  ) u_tree (
      .clk(clk),
      .rst_n(rst_n),
      .leaf_key(leaf_key),
      .min_key(min_key),
      .min_index(min_fifo),
      .min_hot(min_hot)
  );

  // A tree result counts only while its fifo is free and its head has not
  // changed since the leaf that the tree saw; a changed head could be due
  // later than the head of another fifo. The fifo's registers are selected
  // with the one-hot index.
  wire tree_owned;
  wire tree_ok;
  wire tree_urgent;
  reg [ADDR_W-1:0] min_addr;
  reg [DUE_TAG_W-1:0] min_tag;
  integer hot_index;

  always @(*) begin
    min_addr = {ADDR_W{1'b0}};
    min_tag  = {DUE_TAG_W{1'b0}};
    for (hot_index = 0; hot_index < NUM_FIFO; hot_index = hot_index + 1) begin
      min_addr = min_addr | (head_addr[hot_index] & {ADDR_W{min_hot[hot_index]}});
      min_tag  = min_tag | (head_tag[hot_index] & {DUE_TAG_W{min_hot[hot_index]}});
    end
  end

  assign min_ns = min_key[LEAF_KEY_W-1:1];
  assign tree_owned = ((min_hot & owned) != {NUM_FIFO{1'b0}});
  assign tree_ok = ((min_hot & filled & settled) != {NUM_FIFO{1'b0}}) && !min_key[0] &&
      (min_ns < WINDOW_NS) && !tree_owned;
  assign tree_urgent = tree_ok && (min_ns < URGENT_NS);

  // Older heads, lowest fifo number first. The candidate is chosen a cycle
  // ahead, without the one offered now, and checked again when it is used.
  reg [NUM_FIFO-1:0] flush_hot;
  reg [NUM_FIFO-1:0] flush_next;
  reg [NUM_FIFO-1:0] flush_below;
  wire [NUM_FIFO-1:0] flush_ready;
  wire [NUM_FIFO-1:0] flush_candidate;
  wire flush_ok;
  reg [ADDR_W-1:0] flush_addr;
  reg [DUE_TAG_W-1:0] flush_tag;
  reg [FIFO_W-1:0] flush_fifo;
  reg [FIFO_W:0] index;
  integer span;

  assign flush_ready = flush & ~owned;
  assign flush_ok = ((flush_hot & flush_ready) != {NUM_FIFO{1'b0}});
  assign flush_candidate = flush_ready & ~flush_hot;

  // the lowest candidate, with the candidates below each fifo found in a
  // tree of doubling shifts instead of a chain
  always @(*) begin
    flush_below = flush_candidate << 1;
    for (span = 1; span < NUM_FIFO; span = span * 2) begin
      flush_below = flush_below | (flush_below << span);
    end
    flush_next = flush_candidate & ~flush_below;
  end

  always @(*) begin
    flush_addr = {ADDR_W{1'b0}};
    flush_tag  = {DUE_TAG_W{1'b0}};
    flush_fifo = {FIFO_W{1'b0}};
    for (index = 0; index < NUM_FIFO; index = index + 1) begin
      if (flush_hot[index[FIFO_W-1:0]]) begin
        flush_addr = flush_addr | head_addr[index[FIFO_W-1:0]];
        flush_tag  = flush_tag | head_tag[index[FIFO_W-1:0]];
        flush_fifo = flush_fifo | index[FIFO_W-1:0];
      end
    end
  end

  // an urgent pick waits while a chain ends, because its fifo is masked
  // from the tree until it is issued
  wire pick_hold;

  assign pick_hold = more && pick_valid && pick_urgent;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_hot <= {NUM_FIFO{1'b0}};
      pick_valid <= 1'b0;
      pick_urgent <= 1'b0;
      pick_fifo <= {FIFO_W{1'b0}};
      pick_hot <= {NUM_FIFO{1'b0}};
      pick_addr <= {ADDR_W{1'b0}};
      pick_tag <= {DUE_TAG_W{1'b0}};
    end else begin
      flush_hot <= flush_next;
      if (!pick_hold) begin
        pick_valid  <= tree_ok || flush_ok;
        pick_urgent <= tree_urgent;
        if (tree_urgent || (tree_ok && !flush_ok)) begin
          pick_fifo <= min_fifo;
          pick_hot  <= min_hot;
          pick_addr <= min_addr;
          pick_tag  <= min_tag;
        end else if (flush_ok) begin
          pick_fifo <= flush_fifo;
          pick_hot  <= flush_hot;
          pick_addr <= flush_addr;
          pick_tag  <= flush_tag;
        end
      end
    end
  end

endmodule
