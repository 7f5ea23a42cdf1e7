module cvy_sta_pred_mark (
    clk,
    rst_n,
    replay_valid,
    replay_idx,
    replay_route,
    result_valid,
    result_idx,
    result_fail,
    retire_ptr,
    retire_next,
    head_next,
    live,
    stale,
    wait_flag,
    no_bits,
    route_flat,
    flush,
    mark,
    fail_go,
    fail_idx,
    stale_ready,
    stale_idx,
    stale_hit
);

  `include "cvy_defs.vh"

  parameter DEPTH = ROQ_ETH_DEPTH;

  localparam IDX_W = $clog2(DEPTH);
  localparam PTR_W = ROQ_IDX_W + 1;
  localparam WIDE = 64;
  localparam SPAN = 16;
  localparam COPIES = (DEPTH + SPAN - 1) / SPAN;
  localparam LOW_W = IDX_W - IDX_W / 2;
  localparam GROUPS = DEPTH >> LOW_W;

  input wire clk;
  input wire rst_n;
  input wire replay_valid;
  input wire [IDX_W-1:0] replay_idx;
  input wire [STATE_IDX_W-1:0] replay_route;
  input wire result_valid;
  input wire [IDX_W-1:0] result_idx;
  input wire result_fail;
  input wire [PTR_W-1:0] retire_ptr;
  input wire [PTR_W-1:0] retire_next;
  input wire [PTR_W-1:0] head_next;
  input wire [DEPTH-1:0] live;
  input wire [DEPTH-1:0] stale;
  input wire [DEPTH-1:0] wait_flag;
  input wire [DEPTH-1:0] no_bits;
  input wire [DEPTH*STATE_IDX_W-1:0] route_flat;
  output wire flush;
  output reg [DEPTH-1:0] mark;
  output wire fail_go;
  output wire [IDX_W-1:0] fail_idx;
  output wire stale_ready;
  output wire [IDX_W-1:0] stale_idx;
  output wire [DEPTH-1:0] stale_hit;

  integer entry;
  integer group;

  // replay and failed-MAC events
  reg replay_q;
  reg [IDX_W-1:0] replay_idx_q;
  reg [STATE_IDX_W-1:0] replay_route_q;
  reg fail_q;
  reg [IDX_W-1:0] fail_idx_q;
  reg [GROUPS*STATE_IDX_W-1:0] group_route_q;
  (* keep *) reg [IDX_W-LOW_W-1:0] route_group_q;
  wire [STATE_IDX_W-1:0] fail_route;
  reg fail_bits_q;
  reg flush_q;
  wire [IDX_W-1:0] retire_idx;
  wire fail_wrapped;
  reg [DEPTH-1:0] younger;
  wire fail_marks;

  // oldest stale entry
  wire [PTR_W-1:0] granted_next;
  wire [IDX_W-1:0] head_idx_next;
  wire [IDX_W-1:0] retire_idx_next;
  reg [DEPTH-1:0] head_mask;
  reg [DEPTH-1:0] retire_mask;
  (* keep *) reg [COPIES-1:0] head_above;
  (* keep *) reg [COPIES-1:0] all_granted;
  reg [DEPTH-1:0] open_now;
  reg [WIDE-1:0] eligible_vec;
  reg [WIDE-1:0] stale_wrap;
  wire [WIDE-1:0] eligible_high;
  reg [WIDE-1:0] eligible_reversed;
  reg [WIDE-1:0] high_reversed;
  wire [ROQ_IDX_W-1:0] high_top;
  wire [ROQ_IDX_W-1:0] eligible_top;
  wire [ROQ_IDX_W-1:0] pick_next;
  reg [ROQ_IDX_W-1:0] stale_pick;
  reg [DEPTH-1:0] pick_vec;
  wire unused_pick_bits;
  wire unused_granted_bits;

  // A replay makes the younger PDUs of its route stale, whichever older
  // candidate they were predicted from. A failed MAC makes stale only the
  // younger PDUs without received bits, as they are the ones whose results
  // cannot stand if it is rejected. It is skipped as a predecessor from then
  // on, which gives them its own reference. Its result may not stand either,
  // but its replay marks them again.
  assign retire_idx = retire_ptr[IDX_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_q <= 1'b0;
      fail_q   <= 1'b0;
    end else begin
      replay_q <= replay_valid;
      fail_q   <= result_valid && result_fail;
    end
  end

  // Targets in flight may have searched past a marked entry. A failed MAC
  // with received bits marks none, so it leaves them. The flush has a
  // register of its own, apart from the marks, because it reaches the claims.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= replay_valid || (result_valid && result_fail && no_bits[result_idx]);
    end
  end

  // The flag of received bits is taken with the result. It cannot change
  // meanwhile, as it is written only when the entry is picked as a front,
  // before its request.
  always @(posedge clk) begin
    replay_idx_q   <= replay_idx;
    replay_route_q <= replay_route;
    fail_idx_q     <= result_idx;
    fail_bits_q    <= no_bits[result_idx];
  end

  // The route of the result is read in two halves across the register, to
  // keep most of the route mux off the result port and off the marks. The low
  // index bits pick one route of each group, the kept high bits pick the group.
  always @(posedge clk) begin
    route_group_q <= result_idx[IDX_W-1:LOW_W];
    for (group = 0; group < GROUPS; group = group + 1) begin
      group_route_q[group*STATE_IDX_W+:STATE_IDX_W] <=
          route_flat[{group[IDX_W-LOW_W-1:0], result_idx[LOW_W-1:0]}*STATE_IDX_W+:STATE_IDX_W];
    end
  end

  assign fail_route = group_route_q[route_group_q*STATE_IDX_W+:STATE_IDX_W];

  assign fail_marks = fail_go && fail_bits_q;
  assign flush = flush_q;

  // the result of a stale entry is not used
  assign fail_go  = fail_q && live[fail_idx_q] && !stale[fail_idx_q];
  assign fail_idx = fail_idx_q;

  // younger than the failed entry, from the retire index around the ring
  assign fail_wrapped = (fail_idx_q < retire_idx);

  always @(*) begin
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      younger[entry] = fail_wrapped ?
          ((entry[IDX_W-1:0] > fail_idx_q) && (entry[IDX_W-1:0] < retire_idx)) :
          ((entry[IDX_W-1:0] > fail_idx_q) || (entry[IDX_W-1:0] < retire_idx));
      mark[entry] = live[entry] && ((replay_q &&
          (route_flat[entry*STATE_IDX_W+:STATE_IDX_W] == replay_route_q) &&
          (entry[IDX_W-1:0] != replay_idx_q)) || (fail_marks && no_bits[entry] &&
          (route_flat[entry*STATE_IDX_W+:STATE_IDX_W] == fail_route) && younger[entry]));
    end
  end

  // Oldest entry that waits for re-prediction and is not in the commit
  // pipeline. It is picked once its open request has its result. A younger
  // one is not picked meanwhile, because it would only find the older one
  // stale and be sent back, again and again, ahead of the fronts. Entries
  // below the retire index have wrapped.
  // An entry is open when it lies outside the granted span from the retire
  // index to the head. The span is kept as two registered masks and two flags
  // loaded from the pointers' next values, so no decode of the pointers
  // reaches the pick. The flags are kept in copies of at most SPAN loads.
  assign granted_next = head_next - retire_next;
  assign head_idx_next = head_next[IDX_W-1:0];
  assign retire_idx_next = retire_next[IDX_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_mask <= {DEPTH{1'b1}};
      retire_mask <= {DEPTH{1'b0}};
      head_above <= {COPIES{1'b1}};
      all_granted <= {COPIES{1'b0}};
    end else begin
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin
        head_mask[entry]   <= (entry[IDX_W-1:0] >= head_idx_next);
        retire_mask[entry] <= (entry[IDX_W-1:0] < retire_idx_next);
      end
      head_above <= {COPIES{head_idx_next >= retire_idx_next}};
      all_granted <= {COPIES{granted_next[PTR_W-1:IDX_W] != {(PTR_W - IDX_W) {1'b0}}}};
    end
  end

  always @(*) begin
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      open_now[entry] = !all_granted[entry/SPAN] && (head_above[entry/SPAN] ?
          (head_mask[entry] || retire_mask[entry]) : (head_mask[entry] && retire_mask[entry]));
    end
  end

  always @(posedge clk) begin
    eligible_vec <= {WIDE{1'b0}};
    stale_wrap   <= {WIDE{1'b0}};
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      eligible_vec[entry] <= stale[entry] && open_now[entry];
      stale_wrap[entry]   <= (entry < retire_idx);
    end
  end

  // lowest set bit, as the highest of the reversed vector
  assign eligible_high = eligible_vec & ~stale_wrap;

  always @(*) begin
    for (entry = 0; entry < WIDE; entry = entry + 1) begin
      eligible_reversed[WIDE-1-entry] = eligible_vec[entry];
      high_reversed[WIDE-1-entry] = eligible_high[entry];
    end
  end

  cvy_sta_highest u_high_top (
      .vec(high_reversed),
      .index(high_top)
  );

  cvy_sta_highest u_eligible_top (
      .vec(eligible_reversed),
      .index(eligible_top)
  );

  assign pick_next = ~((|eligible_high) ? high_top : eligible_top);

  // The pick is also kept as a one-hot vector, which is cleared where the
  // entry is granted. The grant is tested a cycle early to keep the head
  // pointer off the claim. An entry stale two cycles ago cannot have been
  // granted in the last cycle, because a waiting entry is never ready a
  // cycle later, and a head moved back by a replay only delays the pick.
  always @(posedge clk) begin
    stale_pick <= pick_next;
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      pick_vec[entry] <= (|eligible_vec) && (pick_next[IDX_W-1:0] == entry[IDX_W-1:0]) &&
          open_now[entry];
    end
  end

  // The pick is two cycles old, so its flags are checked again. An entry
  // granted in the cycle it turned stale is in the commit pipeline by now.
  assign stale_hit = pick_vec & stale & ~wait_flag;
  assign stale_ready = |stale_hit;
  assign stale_idx = stale_pick[IDX_W-1:0];

  // the pick comes in at the widest queue's width
  assign unused_pick_bits = ^stale_pick;

  // only whether every entry is granted is taken from the count
  assign unused_granted_bits = ^{granted_next[IDX_W-1:0], retire_ptr[PTR_W-1:IDX_W]};

endmodule
