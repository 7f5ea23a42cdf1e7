module cvy_sta_pred_mark (
    clk,
    rst_n,
    replay_valid,
    replay_idx,
    replay_route,
    result_valid,
    result_idx,
    result_route,
    result_fail,
    retire_ptr,
    head_ptr,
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
    stale_idx
);

  `include "cvy_defs.vh"

  parameter DEPTH = ROQ_ETH_DEPTH;

  localparam IDX_W = $clog2(DEPTH);
  localparam PTR_W = ROQ_IDX_W + 1;
  localparam GROUP_W = 8;
  localparam NUM_GROUP = 8;
  localparam WIDE = GROUP_W * NUM_GROUP;

  input wire clk;
  input wire rst_n;
  input wire replay_valid;
  input wire [IDX_W-1:0] replay_idx;
  input wire [STATE_IDX_W-1:0] replay_route;
  input wire result_valid;
  input wire [IDX_W-1:0] result_idx;
  input wire [STATE_IDX_W-1:0] result_route;
  input wire result_fail;
  input wire [PTR_W-1:0] retire_ptr;
  input wire [PTR_W-1:0] head_ptr;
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

  integer entry;

  // replay and failed-MAC events
  reg replay_q;
  reg [IDX_W-1:0] replay_idx_q;
  reg [STATE_IDX_W-1:0] replay_route_q;
  reg fail_q;
  reg [IDX_W-1:0] fail_idx_q;
  reg [STATE_IDX_W-1:0] fail_route_q;
  wire [IDX_W-1:0] retire_idx;
  wire [IDX_W-1:0] fail_rel;
  wire fail_marks;

  // oldest stale entry
  wire [PTR_W-1:0] granted;
  wire [IDX_W-1:0] head_idx;
  wire head_ahead;
  wire head_near;
  wire stale_past_head;
  wire stale_before_retire;
  wire stale_ungranted;
  reg [WIDE-1:0] eligible_vec;
  reg [WIDE-1:0] stale_wrap;
  wire [WIDE-1:0] eligible_high;
  reg stale_found;
  reg [ROQ_IDX_W-1:0] stale_pick;
  wire unused_pick_bits;

  // lowest set bit, eight groups of eight
  function automatic [ROQ_IDX_W-1:0] lowest;
    input [WIDE-1:0] vec;
    reg [NUM_GROUP-1:0] any;
    reg [2:0] low[0:NUM_GROUP-1];
    reg [2:0] bottom;
    integer g;
    integer b;
    begin
      bottom = 3'd0;
      for (g = NUM_GROUP - 1; g >= 0; g = g - 1) begin
        any[g] = |vec[g*GROUP_W+:GROUP_W];
        low[g] = 3'd0;
        for (b = GROUP_W - 1; b >= 0; b = b - 1) begin
          if (vec[g*GROUP_W+b]) begin
            low[g] = b[2:0];
          end
        end
        if (any[g]) begin
          bottom = g[2:0];
        end
      end
      lowest = {bottom, low[bottom]};
    end
  endfunction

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

  always @(posedge clk) begin
    replay_idx_q   <= replay_idx;
    replay_route_q <= replay_route;
    fail_idx_q     <= result_idx;
    fail_route_q   <= result_route;
  end

  // Targets in flight may have searched past a marked entry. A failed MAC
  // with received bits marks none, so it leaves them.
  assign fail_marks = fail_go && no_bits[fail_idx_q];
  assign flush = replay_q || (fail_q && no_bits[fail_idx_q]);

  // the result of a stale entry is not used
  assign fail_go  = fail_q && live[fail_idx_q] && !stale[fail_idx_q];
  assign fail_idx = fail_idx_q;
  assign fail_rel = fail_idx_q - retire_idx;

  always @(*) begin
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      mark[entry] = live[entry] && ((replay_q &&
          (route_flat[entry*STATE_IDX_W+:STATE_IDX_W] == replay_route_q) &&
          (entry[IDX_W-1:0] != replay_idx_q)) || (fail_marks && no_bits[entry] &&
          (route_flat[entry*STATE_IDX_W+:STATE_IDX_W] == fail_route_q) &&
          ((entry[IDX_W-1:0] - retire_idx) > fail_rel)));
    end
  end

  // Oldest entry that waits for re-prediction and is not in the commit
  // pipeline. It is picked once its open request has its result. A younger
  // one is not picked meanwhile, because it would only find the older one
  // stale and be sent back, again and again, ahead of the fronts. Entries
  // below the retire index have wrapped.
  assign granted = head_ptr - retire_ptr;

  always @(posedge clk) begin
    eligible_vec <= {WIDE{1'b0}};
    stale_wrap   <= {WIDE{1'b0}};
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      eligible_vec[entry] <= stale[entry] &&
          ({{(PTR_W - IDX_W) {1'b0}}, entry[IDX_W-1:0] - retire_idx} >= granted);
      stale_wrap[entry] <= (entry < retire_idx);
    end
  end

  assign eligible_high = eligible_vec & ~stale_wrap;

  always @(posedge clk) begin
    stale_found <= |eligible_vec;
    stale_pick  <= (|eligible_high) ? lowest(eligible_high) : lowest(eligible_vec);
  end

  // The pick is two cycles old, so its flags are checked again. An entry
  // granted in the cycle it turned stale is in the commit pipeline by now.
  assign stale_idx = stale_pick[IDX_W-1:0];
  assign stale_ready = stale_found && stale[stale_idx] && !wait_flag[stale_idx] && stale_ungranted;

  // Same test as for the eligible entries, built from index compares
  // because a subtract from the head pointer does not fit in the cycle. With
  // the head a whole queue ahead every entry is granted. Otherwise the
  // ungranted entries run from the head up to the retire index, around the
  // ring.
  assign head_idx = head_ptr[IDX_W-1:0];
  assign head_ahead = (head_idx >= retire_idx);
  assign head_near = head_ahead ? (head_ptr[PTR_W-1:IDX_W] == retire_ptr[PTR_W-1:IDX_W]) :
      (head_ptr[PTR_W-1:IDX_W] == retire_ptr[PTR_W-1:IDX_W] + 1'b1);
  assign stale_past_head = (stale_idx >= head_idx);
  assign stale_before_retire = (stale_idx < retire_idx);
  assign stale_ungranted = head_near && (head_ahead ? (stale_past_head || stale_before_retire) :
      (stale_past_head && stale_before_retire));

  // the pick comes in at the widest queue's width
  assign unused_pick_bits = ^stale_pick;

endmodule
