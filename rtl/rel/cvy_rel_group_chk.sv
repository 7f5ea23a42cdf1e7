module cvy_rel_group_chk (
    clk,
    rst_n,
    free_valid,
    store,
    store_fifo,
    store_addr,
    fresh,
    recycled_count,
    fifo_count,
    fifo_head_addr,
    fifo_head_tag,
    issue_valid,
    issue_fifo,
    issue_addr,
    end_valid,
    end_fifo,
    issue_pick,
    pick_fifo,
    pick_addr,
    pick_tag,
    chain,
    issue_tag,
    next_tag,
    now_ns,
    now_epoch,
    move_valid,
    move_tag,
    move_dest
);

  `include "cvy_defs.vh"

  parameter NUM_ENTRY = 1024;
  parameter NUM_FIFO = 40;

  localparam FIFO_W = $clog2(NUM_FIFO);
  localparam ADDR_W = $clog2(NUM_ENTRY);
  localparam COUNT_W = ADDR_W + 1;
  localparam DUE_TAG_W = 18 + EPOCH_W;
  // the mover takes no entry earlier than this before its due time
  localparam [17:0] WINDOW_NS = 128;

  input wire clk;
  input wire rst_n;
  input wire free_valid;
  input wire store;
  input wire [FIFO_W-1:0] store_fifo;
  input wire [ADDR_W-1:0] store_addr;
  input wire [COUNT_W-1:0] fresh;
  input wire [COUNT_W-1:0] recycled_count;
  input wire [NUM_FIFO*COUNT_W-1:0] fifo_count;
  input wire [NUM_FIFO*ADDR_W-1:0] fifo_head_addr;
  input wire [NUM_FIFO*DUE_TAG_W-1:0] fifo_head_tag;
  input wire issue_valid;
  input wire [FIFO_W-1:0] issue_fifo;
  input wire [ADDR_W-1:0] issue_addr;
  input wire end_valid;
  input wire [FIFO_W-1:0] end_fifo;
  input wire issue_pick;
  input wire [FIFO_W-1:0] pick_fifo;
  input wire [ADDR_W-1:0] pick_addr;
  input wire [DUE_TAG_W-1:0] pick_tag;
  input wire chain;
  input wire [DUE_TAG_W-1:0] issue_tag;
  input wire [DUE_TAG_W-1:0] next_tag;
  input wire [17:0] now_ns;
  input wire [EPOCH_W-1:0] now_epoch;
  input wire move_valid;
  input wire [DUE_TAG_W-1:0] move_tag;
  input wire [NUM_PORT-1:0] move_dest;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // every entry is either free or counted in exactly one fifo
  logic [COUNT_W+FIFO_W-1:0] listed;
  wire [COUNT_W-1:0] in_use = fresh - recycled_count;

  always_comb begin
    listed = '0;
    for (int fifo = 0; fifo < NUM_FIFO; fifo++) begin
      listed += {{FIFO_W{1'b0}}, fifo_count[fifo*COUNT_W+:COUNT_W]};
    end
  end

  a_entries_conserved :
  assert property (listed == {{FIFO_W{1'b0}}, in_use})
  else $error("calendar lists %0d entries, free list accounts for %0d", listed, in_use);

  a_store_free :
  assert property (store |-> free_valid)
  else $error("calendar store without a free entry");

  a_store_fifo :
  assert property (store |-> store_fifo < NUM_FIFO);

  a_move_listed :
  assert property (issue_valid |-> fifo_count[issue_fifo*COUNT_W+:COUNT_W] != '0)
  else $error("mover takes an entry of empty fifo %0d", issue_fifo);

  // a pick is issued only while its fifo still shows the head it was made from
  a_pick_current :
  assert property (issue_pick |-> fifo_count[pick_fifo*COUNT_W+:COUNT_W] != '0 &&
      fifo_head_addr[pick_fifo*ADDR_W+:ADDR_W] == pick_addr &&
      fifo_head_tag[pick_fifo*DUE_TAG_W+:DUE_TAG_W] == pick_tag)
  else $error("mover issues a stale head of fifo %0d", pick_fifo);

  // Entries in use, kept apart from the free list. The head registers of a
  // fifo under the mover are stale until the chain ends, so they are left
  // out.
  logic [NUM_ENTRY-1:0] used;
  logic [ NUM_FIFO-1:0] head_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used <= '0;
    end else begin
      if (store) used[store_addr] <= 1'b1;
      if (issue_valid) used[issue_addr] <= 1'b0;
    end
  end

  always_comb begin
    for (int fifo = 0; fifo < NUM_FIFO; fifo++) begin
      head_free[fifo] = fifo_count[fifo*COUNT_W+:COUNT_W] != '0 &&
          !(issue_valid && issue_fifo == FIFO_W'(fifo)) && !(end_valid && end_fifo == FIFO_W'(fifo)) &&
          !used[fifo_head_addr[fifo*ADDR_W+:ADDR_W]];
    end
  end

  a_store_unused :
  assert property (store |-> !used[store_addr])
  else $error("calendar stores into entry %0d, which is in use", store_addr);

  a_move_used :
  assert property (issue_valid |-> used[issue_addr])
  else $error("mover takes entry %0d, which is free", issue_addr);

  a_head_used :
  assert property (head_free == '0)
  else $error("a calendar fifo head names a free entry (fifos %h)", head_free);

  // a chain of the current epoch takes only entries of one due time
  a_chain_same_due :
  assert property (chain && next_tag[DUE_TAG_W-1-:EPOCH_W] == now_epoch |-> next_tag == issue_tag);

  // The ordering rule. Within an epoch, an entry moved while an entry moved
  // before it is not yet due is due no earlier than that entry, unless it was
  // stored less than the window before its due time. Such a late entry waits
  // only behind entries due within the window of its store. The latest due
  // time moved so far stands for every entry moved before, and entries of an
  // older epoch are left out.
  logic [17:0] stored_at[NUM_ENTRY];
  logic [17:0] move_stored_at;

  always_ff @(posedge clk) begin
    if (store) stored_at[store_addr] <= now_ns;
    if (issue_valid) move_stored_at <= stored_at[issue_addr];
  end

  wire move_current = move_valid && move_tag[DUE_TAG_W-1-:EPOCH_W] == now_epoch;

  // the whole move order, and the order pushed into each release fifo
  genvar port;
  generate
    for (port = 0; port <= NUM_PORT; port = port + 1) begin : g_order
      wire push = move_current && (port == NUM_PORT || move_dest[port%NUM_PORT]);
      logic last_valid;
      logic [DUE_TAG_W-1:0] last_tag;
      wire [17:0] last_wait = last_tag[17:0] - now_ns;
      wire [17:0] move_step = move_tag[17:0] - last_tag[17:0];
      wire [17:0] last_after_store = last_tag[17:0] - move_stored_at;
      wire last_pending = last_valid && last_tag[DUE_TAG_W-1-:EPOCH_W] == now_epoch &&
          !last_wait[17] && last_wait != '0;
      wire overtaken = push && last_pending && $signed(move_step) < 0;

      // The latest entry is dropped once it is due or of another epoch.
      // Due times are compared modulo 2^18 ns, so a kept entry would look
      // pending again 2^17 ns after its due time, and an epoch value comes
      // back after four steps.
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          last_valid <= 1'b0;
          last_tag   <= '0;
        end else if (push && !overtaken) begin
          last_valid <= 1'b1;
          last_tag   <= move_tag;
        end else if (!last_pending) begin
          last_valid <= 1'b0;
        end
      end

      if (port == NUM_PORT) begin : g_mover
        a_move_due_order :
        assert property (overtaken |-> last_after_store < WINDOW_NS)
        else
          $error(
              "mover moves due %0d, stored at %0d, after due %0d",
              $sampled(
                  move_tag[17:0]
              ),
              $sampled(
                  move_stored_at
              ),
              $sampled(
                  last_tag[17:0]
              )
          );

        c_late_behind :
        cover property (overtaken);
      end else begin : g_release
        a_due_order :
        assert property (overtaken |-> last_after_store < WINDOW_NS)
        else
          $error(
              "release fifo %0d receives due %0d, stored at %0d, behind due %0d",
              port,
              $sampled(
                  move_tag[17:0]
              ),
              $sampled(
                  move_stored_at
              ),
              $sampled(
                  last_tag[17:0]
              )
          );
      end
    end
  endgenerate

  c_chain_long :
  cover property (chain [* 31]);

  c_run_dry :
  cover property (free_valid ##1 !free_valid);

endmodule

bind cvy_rel_group cvy_rel_group_chk #(
    .NUM_ENTRY(NUM_ENTRY),
    .NUM_FIFO (NUM_FIFO)
) u_cvy_rel_group_chk (
    .clk(clk),
    .rst_n(rst_n),
    .free_valid(free_valid),
    .store(store),
    .store_fifo(store_fifo),
    .store_addr(store_addr),
    .fresh(fresh),
    .recycled_count(recycled_count),
    .fifo_count(fifo_count),
    .fifo_head_addr(fifo_head_addr),
    .fifo_head_tag(fifo_head_tag),
    .issue_valid(issue_valid),
    .issue_fifo(issue_fifo),
    .issue_addr(issue_addr),
    .end_valid(end_valid),
    .end_fifo(end_fifo),
    .issue_pick(issue_pick),
    .pick_fifo(pick_fifo),
    .pick_addr(pick_addr),
    .pick_tag(pick_tag),
    .chain(chain),
    .issue_tag(issue_tag),
    .next_tag(next_tag),
    .now_ns(now_ns),
    .now_epoch(now_epoch),
    .move_valid(move_valid),
    .move_tag(move_tag),
    .move_dest(move_dest)
);
