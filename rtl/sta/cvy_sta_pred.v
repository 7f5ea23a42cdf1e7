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
    cand_fresh,
    cand_use,
    result_valid,
    result_entry,
    replay_valid,
    replay_entry,
    retire_valid,
    retire_entry,
    head_ptr,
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
    req_ref
);

  `include "cvy_defs.vh"

  parameter DEPTH = ROQ_ETH_DEPTH;

  localparam IDX_W = $clog2(DEPTH);
  localparam PTR_W = ROQ_IDX_W + 1;
  localparam INFO_W = 1 + PROF_W + KEY_IDX_W + DATA_ID_W + STATE_IDX_W;
  localparam DATA_W = 1 + CELL_IDX_W + LEN_W;
  localparam FIELDS_W = CELL_IDX_W + LEN_W + MAC_LEN_W + FRESH_LEN_W + FRESH_BITS_W + WINDOW_W +
      KEY_IDX_W + DATA_ID_W;
  localparam GROUP_W = 8;
  localparam NUM_GROUP = 8;
  localparam WIDE = GROUP_W * NUM_GROUP;

  localparam [2:0] STEP_IDLE = 3'd0;
  localparam [2:0] STEP_MATCH = 3'd1;
  localparam [2:0] STEP_ENCODE = 3'd2;
  localparam [2:0] STEP_DECIDE = 3'd3;
  localparam [2:0] STEP_CAND = 3'd4;
  localparam [2:0] STEP_READ = 3'd5;
  localparam [2:0] STEP_WAIT = 3'd6;
  localparam [2:0] STEP_SEND = 3'd7;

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
  input wire [FRESH_W-1:0] cand_fresh;
  input wire cand_use;
  input wire result_valid;
  input wire [ROQ_IDX_W-1:0] result_entry;
  input wire replay_valid;
  input wire [ROQ_IDX_W-1:0] replay_entry;
  input wire retire_valid;
  input wire [ROQ_IDX_W-1:0] retire_entry;
  input wire [PTR_W-1:0] head_ptr;
  output reg [PTR_W-1:0] walk_ptr;
  output wire [DEPTH-1:0] waiting;
  output wire read_req;
  input wire read_grant;
  output wire [STATE_IDX_W-1:0] read_index;
  input wire read_done;
  input wire [FRESH_W-1:0] read_fresh;
  output wire req_valid;
  input wire req_take;
  output reg req_replay;
  output wire [ROQ_IDX_W-1:0] req_entry;
  output wire [FIELDS_W-1:0] req_fields;
  output reg [FRESH_W-1:0] req_ref;

  integer entry;

  // message pointers, kept in step with the queue's own
  reg [PTR_W-1:0] wr_ptr;
  reg [PTR_W-1:0] res_ptr;
  reg [PTR_W-1:0] pdu_ptr;
  reg [PTR_W-1:0] retire_ptr;

  // per-entry flags
  reg [DEPTH-1:0] can_flag;
  reg [DEPTH-1:0] live;
  reg [DEPTH-1:0] cand_have;
  reg [DEPTH-1:0] cand_ok;
  reg [DEPTH-1:0] wait_flag;
  reg [DEPTH-1:0] stale;
  reg [STATE_IDX_W-1:0] route[0:DEPTH-1];

  // re-prediction after a replayed PDU
  wire [IDX_W-1:0] retire_idx;
  wire [IDX_W-1:0] replay_idx;
  wire [IDX_W-1:0] retired_idx;
  wire [IDX_W-1:0] cand_idx;
  reg replay_q;
  reg [IDX_W-1:0] replay_idx_q;
  reg [STATE_IDX_W-1:0] replay_route_q;
  reg [DEPTH-1:0] mark;
  reg [DEPTH-1:0] key_hit;
  reg [DEPTH-1:0] cand_hit;
  reg [DEPTH-1:0] cand_drop;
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
  wire [IDX_W-1:0] stale_idx;
  wire stale_ready;

  // front of the walk
  wire [IDX_W-1:0] walk_idx;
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

  // search over the older entries
  reg [2:0] step;
  reg retry;
  reg [IDX_W-1:0] target_idx;
  reg [STATE_IDX_W-1:0] target_route;
  wire [IDX_W-1:0] target_rel;
  wire [IDX_W-1:0] next_target_idx;
  wire front_go;
  reg [WIDE-1:0] pending_vec;
  reg [WIDE-1:0] usable_vec;
  reg [WIDE-1:0] search_wrap;
  wire [WIDE-1:0] usable_wrapped;
  reg any_pending;
  reg found_wrapped;
  reg found_any;
  reg [ROQ_IDX_W-1:0] pick_wrapped;
  reg [ROQ_IDX_W-1:0] pick_any;
  wire [FIELDS_W-1:0] sent_rdata;
  wire [FIELDS_W-1:0] front_fields;
  wire [ROQ_IDX_W-1:0] pick;
  wire [FRESH_W-1:0] cand_rdata;
  wire take;
  wire take_front;
  wire unused_entry_bits;

  // highest set bit, eight groups of eight
  function automatic [ROQ_IDX_W-1:0] highest;
    input [WIDE-1:0] vec;
    reg [NUM_GROUP-1:0] any;
    reg [2:0] low[0:NUM_GROUP-1];
    reg [2:0] top;
    integer g;
    integer b;
    begin
      top = 3'd0;
      for (g = 0; g < NUM_GROUP; g = g + 1) begin
        any[g] = |vec[g*GROUP_W+:GROUP_W];
        low[g] = 3'd0;
        for (b = 0; b < GROUP_W; b = b + 1) begin
          if (vec[g*GROUP_W+b]) begin
            low[g] = b[2:0];
          end
        end
        if (any[g]) begin
          top = g[2:0];
        end
      end
      highest = {top, low[top]};
    end
  endfunction

  // lowest set bit, in the same form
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

  // message pointers and flags written with the messages
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {PTR_W{1'b0}};
      res_ptr <= {PTR_W{1'b0}};
      pdu_ptr <= {PTR_W{1'b0}};
      retire_ptr <= {PTR_W{1'b0}};
    end else begin
      if (retire_valid) begin
        retire_ptr <= retire_ptr + 1'b1;
      end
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

  // The front is read a cycle ahead, past a plain entry at once. Both
  // pointers are compared as registered, so the entry's words were written
  // in an earlier cycle than the read. A taken request moves the walk only
  // at the clock edge, which keeps the room input off the read address, so
  // the next front is read one cycle later.
  assign walk_idx   = walk_ptr[IDX_W-1:0];
  assign pass_plain = front_valid_f1 && !secured_f1;
  assign read_ptr   = walk_ptr + {{(PTR_W - 1) {1'b0}}, pass_plain};
  assign read_idx   = read_ptr[IDX_W-1:0];
  assign front_ok   = (read_ptr != res_ptr) && (read_ptr != pdu_ptr);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_ptr <= {PTR_W{1'b0}};
      front_valid_f1 <= 1'b0;
    end else begin
      walk_ptr <= read_ptr + {{(PTR_W - 1) {1'b0}}, take_front};
      front_valid_f1 <= front_ok && !take_front;
    end
  end

  always @(posedge clk) begin
    front_can_f1 <= can_flag[read_idx];
  end

  assign {info_secured_f1, prof_f1, key_idx_f1, data_id_f1, route_f1} = info_f1;
  assign {handle_valid_f1, handle_f1, len_f1} = data_f1;
  assign secured_f1 = front_can_f1 && info_secured_f1 && handle_valid_f1;

  // Oldest entry that waits for re-prediction, has no request open and is
  // not in the commit pipeline. Entries below the retire index have wrapped.
  assign retire_idx = retire_ptr[IDX_W-1:0];
  assign granted = head_ptr - retire_ptr;

  always @(posedge clk) begin
    eligible_vec <= {WIDE{1'b0}};
    stale_wrap   <= {WIDE{1'b0}};
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      eligible_vec[entry] <= stale[entry] && !wait_flag[entry] &&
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

  assign front_go = front_valid_f1 && secured_f1;
  assign next_target_idx = stale_ready ? stale_idx : walk_idx;

  // search steps for a re-prediction first, else for a secured front
  assign take = (step == STEP_SEND) && req_take;
  assign take_front = take && !retry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step <= STEP_IDLE;
    end else begin
      case (step)
        STEP_IDLE: begin
          if (stale_ready || front_go) begin
            step <= STEP_MATCH;
          end
        end
        STEP_MATCH: step <= STEP_ENCODE;
        STEP_ENCODE: step <= STEP_DECIDE;
        STEP_DECIDE: begin
          if (any_pending) begin
            step <= STEP_IDLE;
          end else if (found_any) begin
            step <= STEP_CAND;
          end else begin
            step <= STEP_READ;
          end
        end
        STEP_CAND: step <= STEP_SEND;
        STEP_READ: begin
          if (read_grant) begin
            step <= STEP_WAIT;
          end
        end
        STEP_WAIT: begin
          if (read_done) begin
            step <= STEP_SEND;
          end
        end
        STEP_SEND: begin
          if (req_take) begin
            step <= STEP_IDLE;
          end
        end
        default: step <= STEP_IDLE;
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry <= 1'b0;
      req_replay <= 1'b0;
      target_idx <= {IDX_W{1'b0}};
    end else if (step == STEP_IDLE) begin
      retry <= stale_ready;
      req_replay <= stale_ready;
      target_idx <= next_target_idx;
    end
  end

  always @(posedge clk) begin
    if (step == STEP_IDLE) begin
      target_route <= stale_ready ? route[stale_idx] : route_f1;
    end
  end

  // Live entries older than the target and of its route. The youngest is
  // the one furthest from the retire index.
  assign target_rel = target_idx - retire_idx;

  always @(posedge clk) begin
    pending_vec <= {WIDE{1'b0}};
    usable_vec  <= {WIDE{1'b0}};
    search_wrap <= {WIDE{1'b0}};
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      pending_vec[entry] <= live[entry] && (route[entry] == target_route) &&
          ((entry[IDX_W-1:0] - retire_idx) < target_rel) && !cand_have[entry];
      usable_vec[entry] <= live[entry] && (route[entry] == target_route) &&
          ((entry[IDX_W-1:0] - retire_idx) < target_rel) && cand_have[entry] && cand_ok[entry];
      search_wrap[entry] <= (entry < retire_idx);
    end
  end

  assign usable_wrapped = usable_vec & search_wrap;

  always @(posedge clk) begin
    any_pending   <= |pending_vec;
    found_wrapped <= |usable_wrapped;
    found_any     <= |usable_vec;
    pick_wrapped  <= highest(usable_wrapped);
    pick_any      <= highest(usable_vec);
  end

  assign pick = found_wrapped ? pick_wrapped : pick_any;

  // entry numbers come in at the widest queue's width
  assign unused_entry_bits = ^{cand_entry, result_entry, replay_entry, retire_entry, pick,
      stale_pick};

  cvy_ram_tp #(
      .DEPTH(DEPTH),
      .WIDTH(FRESH_W)
  ) u_cand_ram (
      .clk(clk),
      .rd_en(step == STEP_DECIDE),
      .rd_addr(pick[IDX_W-1:0]),
      .rd_data(cand_rdata),
      .wr_en(cand_valid),
      .wr_addr(cand_entry[IDX_W-1:0]),
      .wr_data(cand_fresh)
  );

  always @(posedge clk) begin
    if (step == STEP_CAND) begin
      req_ref <= cand_rdata;
    end else if ((step == STEP_WAIT) && read_done) begin
      req_ref <= read_fresh;
    end
  end

  assign read_req = (step == STEP_READ);
  assign read_index = target_route;

  // A new request takes the profile as it is when the request leaves. A
  // re-prediction repeats the fields of the first request.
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
      .rd_en(1'b1),
      .rd_addr(target_idx),
      .rd_data(sent_rdata),
      .wr_en(take_front),
      .wr_addr(walk_idx),
      .wr_data(front_fields)
  );

  assign req_valid = (step == STEP_SEND);
  assign req_entry = {{(ROQ_IDX_W - IDX_W) {1'b0}}, target_idx};
  assign req_fields = retry ? sent_rdata : front_fields;

  // A replay makes the younger PDUs of its route stale, whichever older
  // candidate they were predicted from. A drop marks none of them, because
  // their results often still stand and the commit check replays any that
  // does not.
  assign replay_idx = replay_entry[IDX_W-1:0];
  assign retired_idx = retire_entry[IDX_W-1:0];
  assign cand_idx = cand_entry[IDX_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_q <= 1'b0;
    end else begin
      replay_q <= replay_valid;
    end
  end

  always @(posedge clk) begin
    replay_idx_q   <= replay_idx;
    replay_route_q <= route[replay_idx];
  end

  always @(*) begin
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      mark[entry] = replay_q && live[entry] && (route[entry] == replay_route_q) &&
          (entry[IDX_W-1:0] != replay_idx_q);
    end
  end

  // entry flags, where a later assignment wins
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= {DEPTH{1'b0}};
      wait_flag <= {DEPTH{1'b0}};
      stale <= {DEPTH{1'b0}};
    end else begin
      stale <= stale | mark;
      if (key_valid) begin
        live[wr_ptr[IDX_W-1:0]] <= 1'b0;
        wait_flag[wr_ptr[IDX_W-1:0]] <= 1'b0;
        stale[wr_ptr[IDX_W-1:0]] <= 1'b0;
      end
      if (retire_valid) begin
        live[retired_idx]  <= 1'b0;
        stale[retired_idx] <= 1'b0;
      end
      if (result_valid) begin
        wait_flag[result_entry[IDX_W-1:0]] <= 1'b0;
      end
      if (replay_valid) begin
        wait_flag[replay_idx] <= 1'b1;
        stale[replay_idx] <= 1'b0;
      end
      if (take) begin
        live[target_idx] <= 1'b1;
        wait_flag[target_idx] <= 1'b1;
        stale[target_idx] <= 1'b0;
      end
    end
  end

  // The candidate flags are decoded per entry, with each entry's own stale
  // and mark bits. The candidate and take inputs arrive late from the ports,
  // so they select last instead of addressing a read of the flags.
  always @(*) begin
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      key_hit[entry] = key_valid && (wr_ptr[IDX_W-1:0] == entry[IDX_W-1:0]);
      cand_hit[entry] = cand_valid && (cand_idx == entry[IDX_W-1:0]);
      cand_drop[entry] = (replay_valid && (replay_idx == entry[IDX_W-1:0])) ||
          (take && (target_idx == entry[IDX_W-1:0]));
    end
  end

  // the late candidate of a stale entry is not used
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_have <= {DEPTH{1'b0}};
      cand_ok   <= {DEPTH{1'b0}};
    end else begin
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin
        if (cand_drop[entry]) begin
          cand_have[entry] <= 1'b0;
        end else if (cand_hit[entry]) begin
          cand_have[entry] <= !stale[entry] && !mark[entry];
        end else if (key_hit[entry]) begin
          cand_have[entry] <= 1'b0;
        end else begin
          cand_have[entry] <= cand_have[entry] && !mark[entry];
        end
        if (cand_hit[entry]) begin
          cand_ok[entry] <= cand_use;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (take_front) begin
      route[walk_idx] <= route_f1;
    end
  end

  assign waiting = wait_flag | stale;

endmodule
