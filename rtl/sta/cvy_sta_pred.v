module cvy_sta_pred (
    clk,
    rst_n,
    cfg_sec_mac_len,
    cfg_sec_fresh_len,
    cfg_sec_fresh_bits,
    cfg_sec_window,
    key_valid,
    key_can,
    pdu_valid,
    pdu_handle_valid,
    pdu_handle,
    pdu_len,
    res_valid,
    res_secured,
    res_prof,
    res_key_idx,
    res_data_id,
    res_state_idx,
    cand_valid,
    cand_entry,
    cand_next,
    result_valid,
    result_entry,
    result_fail,
    replay_valid,
    replay_entry,
    retire_valid,
    retire_entry,
    head_ptr,
    head_next,
    walk_ptr,
    waiting,
    read_req,
    read_grant,
    read_index,
    read_done,
    read_fresh,
    req_valid,
    req_take,
    req_replay,
    req_entry,
    req_fields,
    req_ref,
    req_chain,
    req_prev
);

  `include "cvy_defs.vh"

  parameter DEPTH = ROQ_ETH_DEPTH;

  localparam IDX_W = $clog2(DEPTH);
  localparam PTR_W = ROQ_IDX_W + 1;
  localparam INFO_W = 1 + PROF_W + KEY_IDX_W + DATA_ID_W + STATE_IDX_W;
  localparam DATA_W = 1 + CELL_IDX_W + LEN_W;
  localparam FIELDS_W = CELL_IDX_W + LEN_W + MAC_LEN_W + FRESH_LEN_W + FRESH_BITS_W + WINDOW_W +
      KEY_IDX_W + DATA_ID_W;
  localparam WIDE = 64;

  // where a target's reference comes from
  localparam [1:0] REF_READ = 2'd0;
  localparam [1:0] REF_RAM = 2'd1;
  localparam [1:0] REF_CHAIN = 2'd2;
  localparam [1:0] REF_VALUE = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire [NUM_PROF*MAC_LEN_W-1:0] cfg_sec_mac_len;
  input wire [NUM_PROF*FRESH_LEN_W-1:0] cfg_sec_fresh_len;
  input wire [NUM_PROF*FRESH_BITS_W-1:0] cfg_sec_fresh_bits;
  input wire [NUM_PROF*WINDOW_W-1:0] cfg_sec_window;
  input wire key_valid;
  input wire key_can;
  input wire pdu_valid;
  input wire pdu_handle_valid;
  input wire [CELL_IDX_W-1:0] pdu_handle;
  input wire [LEN_W-1:0] pdu_len;
  input wire res_valid;
  input wire res_secured;
  input wire [PROF_W-1:0] res_prof;
  input wire [KEY_IDX_W-1:0] res_key_idx;
  input wire [DATA_ID_W-1:0] res_data_id;
  input wire [STATE_IDX_W-1:0] res_state_idx;
  input wire cand_valid;
  input wire [ROQ_IDX_W-1:0] cand_entry;
  input wire [FRESH_W-1:0] cand_next;
  input wire result_valid;
  input wire [ROQ_IDX_W-1:0] result_entry;
  input wire result_fail;
  input wire replay_valid;
  input wire [ROQ_IDX_W-1:0] replay_entry;
  input wire retire_valid;
  input wire [ROQ_IDX_W-1:0] retire_entry;
  input wire [PTR_W-1:0] head_ptr;
  input wire [PTR_W-1:0] head_next;
  output reg [PTR_W-1:0] walk_ptr;
  output wire [DEPTH-1:0] waiting;
  output wire read_req;
  input wire read_grant;
  output wire [STATE_IDX_W-1:0] read_index;
  input wire read_done;
  input wire [FRESH_W-1:0] read_fresh;
  output wire req_valid;
  input wire req_take;
  output wire req_replay;
  output wire [ROQ_IDX_W-1:0] req_entry;
  output reg [FIELDS_W-1:0] req_fields;
  output reg [FRESH_W-1:0] req_ref;
  output wire req_chain;
  output wire [ROQ_IDX_W-1:0] req_prev;

  integer entry;

  // message pointers, kept in step with the queue's own
  reg [PTR_W-1:0] wr_ptr;
  reg [PTR_W-1:0] res_ptr;
  reg [PTR_W-1:0] pdu_ptr;
  reg [PTR_W-1:0] retire_ptr;
  wire [PTR_W-1:0] retire_next;

  // per-entry flags
  reg [DEPTH-1:0] can_flag;
  reg [DEPTH-1:0] live;
  reg [DEPTH-1:0] cand_have;
  reg [DEPTH-1:0] wait_flag;
  reg [DEPTH-1:0] stale;
  reg [DEPTH-1:0] failed;
  reg [DEPTH-1:0] no_bits;
  reg [STATE_IDX_W-1:0] route[0:DEPTH-1];

  // re-prediction after a replay or a failed MAC
  wire [IDX_W-1:0] retire_idx;
  wire [IDX_W-1:0] replay_idx;
  wire [IDX_W-1:0] retired_idx;
  wire [IDX_W-1:0] cand_idx;
  wire [DEPTH-1:0] mark;
  wire [IDX_W-1:0] result_idx;
  wire fail_go;
  wire [IDX_W-1:0] fail_idx;
  reg [DEPTH*STATE_IDX_W-1:0] route_flat;
  reg [DEPTH-1:0] key_hit;
  reg [DEPTH-1:0] cand_hit;
  reg [DEPTH-1:0] claim_hit;
  reg [DEPTH-1:0] undo_hit;
  reg [DEPTH-1:0] undo_front;
  wire [IDX_W-1:0] stale_idx;
  wire [DEPTH-1:0] stale_hit;
  wire stale_ready;

  // scan ahead of the requests
  reg [PTR_W-1:0] scan_ptr;
  wire [IDX_W-1:0] scan_idx;
  wire [PTR_W-1:0] read_ptr;
  wire [IDX_W-1:0] read_idx;
  wire front_ok;
  wire pass_plain;
  reg front_valid_f1;
  reg front_can_f1;
  wire [INFO_W-1:0] info_f1;
  wire [DATA_W-1:0] data_f1;
  wire info_secured_f1;
  wire [PROF_W-1:0] prof_f1;
  wire [KEY_IDX_W-1:0] key_idx_f1;
  wire [DATA_ID_W-1:0] data_id_f1;
  wire [STATE_IDX_W-1:0] route_f1;
  wire handle_valid_f1;
  wire [CELL_IDX_W-1:0] handle_f1;
  wire [LEN_W-1:0] len_f1;
  wire secured_f1;
  wire [FIELDS_W-1:0] front_fields;
  wire front_go;

  // s0: pick of a re-prediction first, else of the secured front
  wire pick_s0;
  wire pick_front_s0;
  wire [IDX_W-1:0] pick_idx_s0;
  wire [STATE_IDX_W-1:0] pick_route_s0;

  // target stages
  reg valid_s1;
  reg front_s1;
  reg [IDX_W-1:0] idx_s1;
  reg [PTR_W-1:0] ptr_s1;
  reg [STATE_IDX_W-1:0] route_s1;
  reg valid_s2;
  reg front_s2;
  reg [IDX_W-1:0] idx_s2;
  reg [PTR_W-1:0] ptr_s2;
  reg [STATE_IDX_W-1:0] route_s2;
  reg valid_s3;
  reg front_s3;
  reg [IDX_W-1:0] idx_s3;
  reg [PTR_W-1:0] ptr_s3;
  reg [STATE_IDX_W-1:0] route_s3;
  reg valid_s4;
  reg front_s4;
  reg [IDX_W-1:0] idx_s4;
  reg [PTR_W-1:0] ptr_s4;
  reg [STATE_IDX_W-1:0] route_s4;
  reg [1:0] source_s4;
  reg [IDX_W-1:0] prev_s4;
  reg [FRESH_W-1:0] ref_s4;
  reg valid_s5;
  reg front_s5;
  reg [IDX_W-1:0] idx_s5;
  reg [PTR_W-1:0] ptr_s5;
  reg [STATE_IDX_W-1:0] route_s5;
  reg [1:0] source_s5;
  reg read_sent_s5;
  reg read_open;
  reg [IDX_W-1:0] prev_s5;

  // s1 match and s2 encode
  wire [IDX_W-1:0] rel_s1;
  reg [WIDE-1:0] older_s2;
  reg [WIDE-1:0] older_stale_s2;
  reg [WIDE-1:0] wrap_s2;
  wire [WIDE-1:0] live_wide;
  wire [WIDE-1:0] failed_wide;
  wire [WIDE-1:0] older_live_s2;
  wire [WIDE-1:0] older_wrapped_s2;
  wire [WIDE-1:0] stale_wrapped_s2;
  wire [ROQ_IDX_W-1:0] wrapped_top_s2;
  wire [ROQ_IDX_W-1:0] any_top_s2;
  wire [ROQ_IDX_W-1:0] stale_wrapped_top_s2;
  wire [ROQ_IDX_W-1:0] stale_any_top_s2;
  wire [IDX_W-1:0] prev_s2;
  wire [IDX_W-1:0] prev_stale_s2;
  wire gone_s2;
  reg found_s3;
  reg [IDX_W-1:0] prev_s3;
  // The decision to give a target back is registered in copies, one for the
  // stage moves and the pick and one for the give-backs, as each reaches
  // every entry's flags. The copies carry keep, or synthesis joins them.
  (* keep *) reg gone_move_s3;
  (* keep *) reg gone_cancel_s3;

  // s3 decide
  wire abort_s3;
  wire abort_cancel_s3;
  wire [1:0] source_s3;
  wire catch_s3;
  wire catch_s4;
  wire catch_s5;
  wire [FRESH_W-1:0] cand_rdata;
  wire [FIELDS_W-1:0] sent_rdata;

  // stage moves
  wire take_s5;
  wire free_s5;
  wire move_s4;
  wire free_s4;
  wire move_s3;
  wire free_s3;
  wire move_s2;
  wire free_s2;
  wire move_s1;
  wire free_s1;
  wire flush;
  wire [5:1] cancel;
  reg [1:0] front_hold;
  reg rewind;
  reg [PTR_W-1:0] rewind_ptr;
  reg [PTR_W-1:0] scan_next;
  reg [PTR_W-1:0] walk_next;
  wire unused_entry_bits;
  wire unused_head_bits;

  // message pointers and flags written with the messages
  assign retire_next = retire_ptr + {{(PTR_W - 1) {1'b0}}, retire_valid};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {PTR_W{1'b0}};
      res_ptr <= {PTR_W{1'b0}};
      pdu_ptr <= {PTR_W{1'b0}};
      retire_ptr <= {PTR_W{1'b0}};
    end else begin
      retire_ptr <= retire_next;
      if (key_valid) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (res_valid) begin
        res_ptr <= res_ptr + 1'b1;
      end
      if (pdu_valid) begin
        pdu_ptr <= pdu_ptr + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (key_valid) begin
      can_flag[wr_ptr[IDX_W-1:0]] <= key_can;
    end
  end

  cvy_ram_tp #(
      .DEPTH(DEPTH),
      .WIDTH(INFO_W)
  ) u_info_ram (
      .clk(clk),
      .rd_en(1'b1),
      .rd_addr(read_idx),
      .rd_data(info_f1),
      .wr_en(res_valid),
      .wr_addr(res_ptr[IDX_W-1:0]),
      .wr_data({res_secured, res_prof, res_key_idx, res_data_id, res_state_idx})
  );

  cvy_ram_tp #(
      .DEPTH(DEPTH),
      .WIDTH(DATA_W)
  ) u_data_ram (
      .clk(clk),
      .rd_en(1'b1),
      .rd_addr(read_idx),
      .rd_data(data_f1),
      .wr_en(pdu_valid),
      .wr_addr(pdu_ptr[IDX_W-1:0]),
      .wr_data({pdu_handle_valid, pdu_handle, pdu_len})
  );

  // The scan reads the front a cycle ahead, past a plain entry at once.
  // Both pointers are compared as registered, so the entry's words were
  // written in an earlier cycle than the read. A picked front moves the
  // scan only at the clock edge, so the next front is read one cycle later.
  assign scan_idx   = scan_ptr[IDX_W-1:0];
  assign pass_plain = front_valid_f1 && !secured_f1;
  assign read_ptr   = scan_ptr + {{(PTR_W - 1) {1'b0}}, pass_plain};
  assign read_idx   = read_ptr[IDX_W-1:0];
  assign front_ok   = (read_ptr != res_ptr) && (read_ptr != pdu_ptr);

  always @(posedge clk) begin
    front_can_f1 <= can_flag[read_idx];
  end

  assign {info_secured_f1, prof_f1, key_idx_f1, data_id_f1, route_f1} = info_f1;
  assign {handle_valid_f1, handle_f1, len_f1} = data_f1;
  assign secured_f1 = front_can_f1 && info_secured_f1 && handle_valid_f1;
  assign front_go = front_valid_f1 && secured_f1;

  assign retire_idx = retire_ptr[IDX_W-1:0];

  // Stage moves, each stage waits only for the one ahead of it. The offer
  // stage is free again in the cycle after a take, which keeps the take off
  // the moves; the request register sends a channel every other cycle at
  // most anyway.
  assign take_s5 = req_valid && req_take;
  assign free_s5 = !valid_s5;
  assign move_s4 = valid_s4 && free_s5;
  assign free_s4 = !valid_s4 || move_s4;
  assign move_s3 = valid_s3 && !abort_s3 && free_s4;
  assign free_s3 = !valid_s3 || move_s3;
  assign move_s2 = valid_s2 && free_s3;
  assign free_s2 = !valid_s2 || move_s2;
  assign move_s1 = valid_s1 && free_s2;
  assign free_s1 = !valid_s1 || move_s1;

  // A replay or a failed MAC of the channel marks entries that targets in
  // flight may have searched past, so they are all given back, and none is
  // offered in that cycle. A target whose youngest older entry is stale is
  // given back with the targets behind it.
  assign cancel[5] = flush && valid_s5;
  assign cancel[4] = flush && valid_s4;
  assign cancel[3] = (flush || abort_cancel_s3) && valid_s3;
  assign cancel[2] = (flush || abort_cancel_s3) && valid_s2;
  assign cancel[1] = (flush || abort_cancel_s3) && valid_s1;

  // A target given back is often a front whose predecessor is stale, and
  // that predecessor reaches the stale pick only three cycles after it is
  // given back too. Fronts wait that long, so the older PDU goes first.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_hold <= 2'd0;
    end else if (|cancel) begin
      front_hold <= 2'd3;
    end else if (front_hold != 2'd0) begin
      front_hold <= front_hold - 2'd1;
    end
  end

  assign pick_s0 = free_s1 && !flush && !abort_s3 &&
      (stale_ready || (front_go && (front_hold == 2'd0)));
  assign pick_front_s0 = pick_s0 && !stale_ready;
  assign pick_idx_s0 = stale_ready ? stale_idx : scan_idx;
  assign pick_route_s0 = stale_ready ? route[stale_idx] : route_f1;

  // the oldest front given back is where the scan starts again
  always @(*) begin
    rewind = 1'b0;
    rewind_ptr = scan_ptr;
    if (cancel[1] && front_s1) begin
      rewind = 1'b1;
      rewind_ptr = ptr_s1;
    end
    if (cancel[2] && front_s2) begin
      rewind = 1'b1;
      rewind_ptr = ptr_s2;
    end
    if (cancel[3] && front_s3) begin
      rewind = 1'b1;
      rewind_ptr = ptr_s3;
    end
    if (cancel[4] && front_s4) begin
      rewind = 1'b1;
      rewind_ptr = ptr_s4;
    end
    if (cancel[5] && front_s5) begin
      rewind = 1'b1;
      rewind_ptr = ptr_s5;
    end
  end

  always @(*) begin
    if (rewind) begin
      scan_next = rewind_ptr;
    end else begin
      scan_next = read_ptr + {{(PTR_W - 1) {1'b0}}, pick_front_s0};
    end
  end

  // The walk seen by the queue stops at the oldest front still in flight,
  // so it passes a secured PDU only once its request has been taken.
  always @(*) begin
    walk_next = scan_next;
    if (pick_front_s0) begin
      walk_next = scan_ptr;
    end
    if (valid_s1 && front_s1 && !cancel[1]) begin
      walk_next = ptr_s1;
    end
    if (valid_s2 && front_s2 && !cancel[2]) begin
      walk_next = ptr_s2;
    end
    if (valid_s3 && front_s3 && !cancel[3]) begin
      walk_next = ptr_s3;
    end
    if (valid_s4 && front_s4 && !cancel[4]) begin
      walk_next = ptr_s4;
    end
    if (valid_s5 && front_s5 && !cancel[5]) begin
      walk_next = ptr_s5;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_ptr <= {PTR_W{1'b0}};
      walk_ptr <= {PTR_W{1'b0}};
      front_valid_f1 <= 1'b0;
    end else begin
      scan_ptr <= scan_next;
      walk_ptr <= walk_next;
      front_valid_f1 <= front_ok && !pick_front_s0 && !rewind;
    end
  end

  // stage valids
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
    end else begin
      if (pick_s0) begin
        valid_s1 <= 1'b1;
      end else if (move_s1 || cancel[1]) begin
        valid_s1 <= 1'b0;
      end
      if (move_s1 && !cancel[1]) begin
        valid_s2 <= 1'b1;
      end else if (move_s2 || cancel[2]) begin
        valid_s2 <= 1'b0;
      end
      if (move_s2 && !cancel[2]) begin
        valid_s3 <= 1'b1;
      end else if (move_s3 || cancel[3]) begin
        valid_s3 <= 1'b0;
      end
      if (move_s3 && !cancel[3]) begin
        valid_s4 <= 1'b1;
      end else if (move_s4 || cancel[4]) begin
        valid_s4 <= 1'b0;
      end
      if (move_s4 && !cancel[4]) begin
        valid_s5 <= 1'b1;
      end else if (take_s5 || cancel[5]) begin
        valid_s5 <= 1'b0;
      end
    end
  end

  // s0 to s1: the target, with the route of a front written now so that
  // the next target sees it
  always @(posedge clk) begin
    if (free_s1) begin
      front_s1 <= !stale_ready;
      idx_s1   <= pick_idx_s0;
      ptr_s1   <= scan_ptr;
      route_s1 <= pick_route_s0;
    end
    if (pick_front_s0) begin
      route[scan_idx]   <= route_f1;
      no_bits[scan_idx] <=
          (cfg_sec_fresh_bits[prof_f1*FRESH_BITS_W+:FRESH_BITS_W] == {FRESH_BITS_W{1'b0}});
    end
  end

  // s1: live entries of the target's route older than the target
  assign rel_s1 = idx_s1 - retire_idx;

  always @(posedge clk) begin
    if (free_s2) begin
      front_s2 <= front_s1;
      idx_s2 <= idx_s1;
      ptr_s2 <= ptr_s1;
      route_s2 <= route_s1;
      older_s2 <= {WIDE{1'b0}};
      older_stale_s2 <= {WIDE{1'b0}};
      wrap_s2 <= {WIDE{1'b0}};
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin
        older_s2[entry] <= live[entry] && !failed[entry] && (route[entry] == route_s1) &&
            ((entry[IDX_W-1:0] - retire_idx) < rel_s1);
        older_stale_s2[entry] <= stale[entry] && (route[entry] == route_s1) &&
            ((entry[IDX_W-1:0] - retire_idx) < rel_s1);
        wrap_s2[entry] <= (entry < retire_idx);
      end
    end
  end

  // s2: the youngest of them is the one furthest from the retire index,
  // found also among the stale ones alone. One that has been committed
  // since s1 drops out here, as its entry can be taken again soon after.
  assign live_wide = {{(WIDE - DEPTH) {1'b0}}, live};
  assign failed_wide = {{(WIDE - DEPTH) {1'b0}}, failed};
  assign older_live_s2 = older_s2 & live_wide & ~failed_wide;
  assign older_wrapped_s2 = older_live_s2 & wrap_s2;
  assign stale_wrapped_s2 = older_stale_s2 & wrap_s2;

  cvy_sta_highest u_pick_wrapped (
      .vec(older_wrapped_s2),
      .index(wrapped_top_s2)
  );

  cvy_sta_highest u_pick_any (
      .vec(older_live_s2),
      .index(any_top_s2)
  );

  cvy_sta_highest u_stale_wrapped (
      .vec(stale_wrapped_s2),
      .index(stale_wrapped_top_s2)
  );

  cvy_sta_highest u_stale_any (
      .vec(older_stale_s2),
      .index(stale_any_top_s2)
  );

  // Wrapped entries are younger than the others, so they win. The choice is
  // made here, so that stage 3 reads the flags and decides the give-back from
  // registers alone.
  assign prev_s2 = (|older_wrapped_s2) ? wrapped_top_s2[IDX_W-1:0] : any_top_s2[IDX_W-1:0];
  assign prev_stale_s2 = (|stale_wrapped_s2) ? stale_wrapped_top_s2[IDX_W-1:0] :
      stale_any_top_s2[IDX_W-1:0];
  assign gone_s2 = (|older_stale_s2) && (prev_stale_s2 == prev_s2);

  always @(posedge clk) begin
    if (free_s3) begin
      front_s3 <= front_s2;
      idx_s3 <= idx_s2;
      ptr_s3 <= ptr_s2;
      route_s3 <= route_s2;
      found_s3 <= |older_live_s2;
      prev_s3 <= prev_s2;
      gone_move_s3 <= gone_s2;
      gone_cancel_s3 <= gone_s2;
    end
  end

  // s3: the reference is the committed value when there is no such entry
  // or it has been committed while the target waited here, that entry's
  // value for the next PDU when its candidate is in, and else a chain to its
  // request in the MAC unit
  assign abort_s3 = valid_s3 && gone_move_s3;
  assign abort_cancel_s3 = valid_s3 && gone_cancel_s3;
  assign catch_s3 = cand_valid && (cand_idx == prev_s3);
  assign source_s3 = !(found_s3 && live[prev_s3]) ? REF_READ : catch_s3 ? REF_VALUE :
      cand_have[prev_s3] ? REF_RAM : REF_CHAIN;

  cvy_ram_tp #(
      .DEPTH(DEPTH),
      .WIDTH(FRESH_W)
  ) u_cand_ram (
      .clk(clk),
      .rd_en(move_s3),
      .rd_addr(prev_s3),
      .rd_data(cand_rdata),
      .wr_en(cand_valid),
      .wr_addr(cand_idx),
      .wr_data(cand_next)
  );

  // s4: the RAM word arrives in the first cycle here; a candidate for the
  // chained entry turns the chain into a value
  assign catch_s4 = (source_s4 == REF_CHAIN) && cand_valid && (cand_idx == prev_s4);

  always @(posedge clk) begin
    if (free_s4) begin
      front_s4  <= front_s3;
      idx_s4    <= idx_s3;
      ptr_s4    <= ptr_s3;
      route_s4  <= route_s3;
      source_s4 <= source_s3;
      prev_s4   <= prev_s3;
      ref_s4    <= cand_next;
    end else if (source_s4 == REF_RAM) begin
      source_s4 <= REF_VALUE;
      ref_s4    <= cand_rdata;
    end else if (catch_s4) begin
      source_s4 <= REF_VALUE;
      ref_s4    <= cand_next;
    end
  end

  // s5: offer, after the committed value where it is needed
  assign catch_s5 = (source_s5 == REF_CHAIN) && cand_valid && (cand_idx == prev_s5);

  // One read at a time. A target given back while its read is out leaves
  // the read to finish unused.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_open <= 1'b0;
    end else if (read_grant) begin
      read_open <= 1'b1;
    end else if (read_done) begin
      read_open <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_s5 <= REF_READ;
      read_sent_s5 <= 1'b0;
    end else if (free_s5) begin
      source_s5 <= ((source_s4 == REF_RAM) || catch_s4) ? REF_VALUE : source_s4;
      read_sent_s5 <= 1'b0;
    end else if ((source_s5 == REF_READ) && read_sent_s5 && read_done) begin
      source_s5 <= REF_VALUE;
    end else if (read_grant) begin
      read_sent_s5 <= 1'b1;
    end else if (catch_s5) begin
      source_s5 <= REF_VALUE;
    end
  end

  always @(posedge clk) begin
    if (free_s5) begin
      front_s5 <= front_s4;
      idx_s5   <= idx_s4;
      ptr_s5   <= ptr_s4;
      route_s5 <= route_s4;
      prev_s5  <= prev_s4;
      req_ref  <= (source_s4 == REF_RAM) ? cand_rdata : catch_s4 ? cand_next : ref_s4;
    end else if ((source_s5 == REF_READ) && read_sent_s5 && read_done) begin
      req_ref <= read_fresh;
    end else if (catch_s5) begin
      req_ref <= cand_next;
    end
  end

  assign read_req = valid_s5 && (source_s5 == REF_READ) && !read_sent_s5 && !read_open;
  assign read_index = route_s5;

  // A front writes its fields when it is picked, with the profile as it is
  // then. A re-prediction repeats them.
  assign front_fields = {
    handle_f1,
    len_f1,
    cfg_sec_mac_len[prof_f1*MAC_LEN_W+:MAC_LEN_W],
    cfg_sec_fresh_len[prof_f1*FRESH_LEN_W+:FRESH_LEN_W],
    cfg_sec_fresh_bits[prof_f1*FRESH_BITS_W+:FRESH_BITS_W],
    cfg_sec_window[prof_f1*WINDOW_W+:WINDOW_W],
    key_idx_f1,
    data_id_f1
  };

  cvy_ram_tp #(
      .DEPTH(DEPTH),
      .WIDTH(FIELDS_W)
  ) u_sent_ram (
      .clk(clk),
      .rd_en(move_s3),
      .rd_addr(idx_s3),
      .rd_data(sent_rdata),
      .wr_en(pick_front_s0),
      .wr_addr(scan_idx),
      .wr_data(front_fields)
  );

  always @(posedge clk) begin
    if (free_s5) begin
      req_fields <= sent_rdata;
    end
  end

  assign req_valid = valid_s5 && !flush && (source_s5 != REF_READ);
  assign req_replay = !front_s5;
  assign req_entry = {{(ROQ_IDX_W - IDX_W) {1'b0}}, idx_s5};
  assign req_chain = (source_s5 == REF_CHAIN);
  assign req_prev = {{(ROQ_IDX_W - IDX_W) {1'b0}}, prev_s5};

  // entry numbers come in at the widest queue's width
  assign unused_entry_bits = ^{cand_entry, result_entry, replay_entry, retire_entry,
      wrapped_top_s2, any_top_s2, stale_wrapped_top_s2, stale_any_top_s2};

  // the head itself is read only by the checker, the mark takes its next value
  assign unused_head_bits = ^head_ptr;

  assign replay_idx = replay_entry[IDX_W-1:0];
  assign result_idx = result_entry[IDX_W-1:0];
  assign retired_idx = retire_entry[IDX_W-1:0];
  assign cand_idx = cand_entry[IDX_W-1:0];

  // re-prediction marks and the oldest stale entry
  always @(*) begin
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      route_flat[entry*STATE_IDX_W+:STATE_IDX_W] = route[entry];
    end
  end

  cvy_sta_pred_mark #(
      .DEPTH(DEPTH)
  ) u_mark (
      .clk(clk),
      .rst_n(rst_n),
      .replay_valid(replay_valid),
      .replay_idx(replay_idx),
      .replay_route(route[replay_idx]),
      .result_valid(result_valid),
      .result_idx(result_idx),
      .result_fail(result_fail),
      .retire_ptr(retire_ptr),
      .retire_next(retire_next),
      .head_next(head_next),
      .live(live),
      .stale(stale),
      .wait_flag(wait_flag),
      .no_bits(no_bits),
      .route_flat(route_flat),
      .flush(flush),
      .mark(mark),
      .fail_go(fail_go),
      .fail_idx(fail_idx),
      .stale_ready(stale_ready),
      .stale_idx(stale_idx),
      .stale_hit(stale_hit)
  );

  // per-entry strobes of claims and give-backs
  always @(*) begin
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      key_hit[entry] = key_valid && (wr_ptr[IDX_W-1:0] == entry[IDX_W-1:0]);
      cand_hit[entry] = cand_valid && (cand_idx == entry[IDX_W-1:0]);
      claim_hit[entry] = pick_s0 &&
          (stale_ready ? stale_hit[entry] : (scan_idx == entry[IDX_W-1:0]));
      undo_hit[entry] = (cancel[1] && (idx_s1 == entry[IDX_W-1:0])) ||
          (cancel[2] && (idx_s2 == entry[IDX_W-1:0])) ||
          (cancel[3] && (idx_s3 == entry[IDX_W-1:0])) ||
          (cancel[4] && (idx_s4 == entry[IDX_W-1:0])) ||
          (cancel[5] && (idx_s5 == entry[IDX_W-1:0]));
      undo_front[entry] = (cancel[1] && front_s1 && (idx_s1 == entry[IDX_W-1:0])) ||
          (cancel[2] && front_s2 && (idx_s2 == entry[IDX_W-1:0])) ||
          (cancel[3] && front_s3 && (idx_s3 == entry[IDX_W-1:0])) ||
          (cancel[4] && front_s4 && (idx_s4 == entry[IDX_W-1:0])) ||
          (cancel[5] && front_s5 && (idx_s5 == entry[IDX_W-1:0]));
    end
  end

  // Entry flags, where a later assignment wins. A claimed target is live
  // and waits from its pick, so younger targets see it at once. One given
  // back returns to what it was: a front to nothing, a re-prediction to
  // stale.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= {DEPTH{1'b0}};
      wait_flag <= {DEPTH{1'b0}};
      stale <= {DEPTH{1'b0}};
      failed <= {DEPTH{1'b0}};
    end else begin
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin
        if (key_hit[entry] || (retire_valid && (retired_idx == entry[IDX_W-1:0]))) begin
          live[entry] <= 1'b0;
          wait_flag[entry] <= wait_flag[entry] && !key_hit[entry];
          stale[entry] <= 1'b0;
          failed[entry] <= 1'b0;
        end else if (claim_hit[entry]) begin
          live[entry] <= 1'b1;
          wait_flag[entry] <= 1'b1;
          stale[entry] <= 1'b0;
          failed[entry] <= 1'b0;
        end else if (undo_hit[entry]) begin
          live[entry] <= !undo_front[entry];
          wait_flag[entry] <= 1'b0;
          stale[entry] <= !undo_front[entry];
          failed[entry] <= 1'b0;
        end else begin
          stale[entry] <= stale[entry] || mark[entry];
          failed[entry] <= (failed[entry] || (fail_go && (fail_idx == entry[IDX_W-1:0]))) &&
              !mark[entry];
          if (replay_valid && (replay_idx == entry[IDX_W-1:0])) begin
            wait_flag[entry] <= 1'b1;
            stale[entry] <= 1'b0;
            failed[entry] <= 1'b0;
          end else if (result_valid && (result_entry[IDX_W-1:0] == entry[IDX_W-1:0])) begin
            wait_flag[entry] <= 1'b0;
          end
        end
      end
    end
  end

  // The candidate flags are decoded per entry. The candidate input arrives
  // late from the port, so it selects last instead of addressing a read of
  // the flags. The late candidate of a stale entry is not used.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_have <= {DEPTH{1'b0}};
    end else begin
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin
        if (claim_hit[entry] || (replay_valid && (replay_idx == entry[IDX_W-1:0]))) begin
          cand_have[entry] <= 1'b0;
        end else if (cand_hit[entry]) begin
          cand_have[entry] <= !stale[entry] && !mark[entry];
        end else if (key_hit[entry]) begin
          cand_have[entry] <= 1'b0;
        end else begin
          cand_have[entry] <= cand_have[entry] && !mark[entry];
        end
      end
    end
  end

  assign waiting = wait_flag | stale;

endmodule
