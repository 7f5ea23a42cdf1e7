module cvy_ing_store (
    clk,
    rst_n,
    source,
    head_valid,
    head_pop,
    rec_spec_abort,
    rec_key_valid,
    rec_key_load,
    rec_key,
    rec_key_stamp,
    rec_key_flags,
    rec_key_stamp32,
    rec_cell_valid,
    rec_cell_last,
    rec_cell_data,
    rec_tail_valid,
    rec_tail_data,
    rec_close_valid,
    rec_close_kind,
    rec_close_len,
    rec_close_reason,
    rec_end_valid,
    rec_end_reason,
    rec_end_stamp,
    rec_end_drop,
    room,
    pop_req,
    pop_grant,
    pop_empty,
    pop_cell,
    wr_req,
    wr_done,
    wr_cell,
    wr_data,
    wr_next,
    desc_req,
    desc_grant,
    desc_handle,
    desc_data,
    abort_req,
    abort_grant,
    abort_handle,
    abort_ncell,
    drop_valid,
    drop_ready,
    drop_reason,
    drop_source,
    key_valid,
    key,
    key_stamp,
    pdu_valid,
    pdu_handle_valid,
    pdu_handle,
    pdu_len,
    pdu_reason,
    end_valid,
    end_reason,
    end_stamp
);

  `include "cvy_defs.vh"

  localparam PHASE_W = 4;
  localparam [PHASE_W-1:0] PH_SPEC = 4'd0;
  localparam [PHASE_W-1:0] PH_CUR = 4'd1;
  localparam [PHASE_W-1:0] PH_NEXT = 4'd2;
  localparam [PHASE_W-1:0] PH_WRITE = 4'd3;
  localparam [PHASE_W-1:0] PH_TAIL = 4'd4;
  localparam [PHASE_W-1:0] PH_HEAD = 4'd5;
  localparam [PHASE_W-1:0] PH_CLOSE = 4'd6;
  localparam [PHASE_W-1:0] PH_END = 4'd7;
  localparam [PHASE_W-1:0] PH_DONE = 4'd8;
  localparam NUM_PHASE = 8;

  input wire clk;
  input wire rst_n;
  input wire [PORT_W-1:0] source;
  input wire head_valid;
  output reg head_pop;
  input wire rec_spec_abort;
  input wire rec_key_valid;
  input wire rec_key_load;
  input wire [KEY_W-1:0] rec_key;
  input wire [STAMP_W-1:0] rec_key_stamp;
  input wire [2:0] rec_key_flags;
  input wire [31:0] rec_key_stamp32;
  input wire rec_cell_valid;
  input wire rec_cell_last;
  input wire [CELL_W-1:0] rec_cell_data;
  input wire rec_tail_valid;
  input wire [BEAT_W-1:0] rec_tail_data;
  input wire rec_close_valid;
  input wire rec_close_kind;
  input wire [LEN_W-1:0] rec_close_len;
  input wire [REASON_W-1:0] rec_close_reason;
  input wire rec_end_valid;
  input wire [REASON_W-1:0] rec_end_reason;
  input wire [STAMP_W-1:0] rec_end_stamp;
  input wire rec_end_drop;
  input wire room;
  output reg pop_req;
  input wire pop_grant;
  input wire pop_empty;
  input wire [CELL_IDX_W-1:0] pop_cell;
  output reg wr_req;
  input wire wr_done;
  output reg [CELL_IDX_W-1:0] wr_cell;
  output reg [CELL_W-1:0] wr_data;
  output reg [CELL_IDX_W-1:0] wr_next;
  output reg desc_req;
  input wire desc_grant;
  output wire [CELL_IDX_W-1:0] desc_handle;
  output wire [DESC_W-1:0] desc_data;
  output reg abort_req;
  input wire abort_grant;
  output wire [CELL_IDX_W-1:0] abort_handle;
  output wire [NCELL_W-1:0] abort_ncell;
  output reg drop_valid;
  input wire drop_ready;
  output reg [REASON_W-1:0] drop_reason;
  output reg [PORT_W-1:0] drop_source;
  output wire key_valid;
  output wire [KEY_W-1:0] key;
  output wire [STAMP_W-1:0] key_stamp;
  output reg pdu_valid;
  output reg pdu_handle_valid;
  output reg [CELL_IDX_W-1:0] pdu_handle;
  output reg [LEN_W-1:0] pdu_len;
  output reg [REASON_W-1:0] pdu_reason;
  output reg end_valid;
  output reg [REASON_W-1:0] end_reason;
  output reg [STAMP_W-1:0] end_stamp;

  // current record and chain
  reg [NUM_PHASE:0] phase_from;
  reg key_done;
  reg end_block;
  reg [CELL_IDX_W-1:0] head_cell;
  reg head_ok;
  reg [CELL_IDX_W-1:0] cur_cell;
  reg cur_ok;
  reg [CELL_IDX_W-1:0] next_cell;
  reg next_ok;
  reg [NCELL_W-1:0] owned;
  reg dead;
  reg keyed;
  reg entry;
  reg [KEY_W-1:0] saved_key;
  reg [2:0] saved_flags;
  reg [31:0] saved_stamp32;
  reg frame_entry;

  wire spec_pending;
  wire key_ready;
  wire key_now;
  wire key_wait;
  wire keyed_now;
  wire entry_now;
  wire frame_entry_now;
  wire frame_entry_next;
  wire [KEY_W-1:0] key_info;
  wire [2:0] flags_info;
  wire [31:0] stamp32_info;
  wire close_ok;
  wire head_close_ok;
  wire drop_case;
  reg [NUM_PHASE:0] need;
  wire [NUM_PHASE:0] open_need;
  reg [NUM_PHASE:0] below;
  wire [NUM_PHASE:0] first;
  wire later;
  wire any_open;
  wire pop_phase;
  wire write_phase;
  wire work;
  wire has_cells;
  wire spec_done;
  wire close_done;
  wire end_drop;
  wire end_done;
  wire spec_step;
  wire close_step;
  wire end_step;
  wire step_done;
  wire done;
  wire idle_pop;
  wire last_step;
  wire end_merge;
  integer p;
  integer q;

  assign spec_pending = rec_spec_abort && phase_from[PH_SPEC];
  assign key_ready = head_valid && rec_key_valid && !key_done && !end_block;
  assign key_now = key_ready && !spec_pending;
  assign key_wait = head_valid && rec_key_valid && !key_done && !spec_pending && end_block;

  // The phases are chosen as if a key had room, which keeps the late room
  // input away from them. A cell taken in the cycle of a key that finds no
  // room is returned by the frame's abort, and a close or end waits one
  // cycle for the key's outcome.
  assign keyed_now = keyed || key_now;
  assign entry_now = entry || key_now;
  assign frame_entry_now = frame_entry || key_now;
  assign frame_entry_next = frame_entry || (key_now && room);

  // The key fields are saved in every cycle a record with a key is at the
  // head, and read only from the saved copy. A close or drop never goes out
  // in the first cycle of such a record, because that cycle takes the key or
  // waits for it.
  assign key_info = saved_key;
  assign flags_info = saved_flags;
  assign stamp32_info = saved_stamp32;

  // a key goes out only with room, in the cycle the room is seen
  assign key_valid = key_now && room;
  assign key = rec_key;
  assign key_stamp = rec_key_stamp;

  // An entry is only ever made together with its key, so entry_now alone
  // stands for keyed_now && entry_now.
  assign close_ok = entry_now && !dead && (rec_close_reason == RSN_NONE);
  assign drop_case = !entry_now;

  // The head pop phase reads the key without the pending speculative abort,
  // which keeps the phase register out of its own select. While that abort
  // is pending it is the current phase and the close is still ahead, so the
  // head need changes neither the phase nor later.
  assign head_close_ok = (entry || key_ready) && !dead && (rec_close_reason == RSN_NONE);

  always @(*) begin
    need[PH_SPEC]  = rec_spec_abort;
    need[PH_CUR]   = rec_cell_valid && !dead && !cur_ok;
    need[PH_NEXT]  = rec_cell_valid && !dead && !rec_cell_last && !next_ok;
    need[PH_WRITE] = rec_cell_valid && !dead;
    need[PH_TAIL]  = rec_tail_valid && !dead;
    need[PH_HEAD]  = rec_close_valid && head_close_ok && !head_ok;
    need[PH_CLOSE] = rec_close_valid;
    need[PH_END]   = rec_end_valid;
    need[PH_DONE]  = 1'b0;
  end

  // The phase is kept as the set of phases still ahead, so the current
  // phase is the first needed one of that set, and any other is later. The
  // phases above the current one are exactly those with an open phase below.
  assign open_need = need & phase_from;
  assign first = open_need & ~below;
  assign later = |(open_need & ~first);
  assign any_open = |open_need;

  // The requests are decoded from the open phases rather than from first,
  // which keeps the priority chain ahead of the arbiters short.
  assign pop_phase = !open_need[PH_SPEC] && (open_need[PH_CUR] || open_need[PH_NEXT] ||
      (open_need[PH_HEAD] && !open_need[PH_WRITE] && !open_need[PH_TAIL]));
  assign write_phase = !open_need[PH_SPEC] && !open_need[PH_CUR] && !open_need[PH_NEXT] &&
      (open_need[PH_WRITE] || open_need[PH_TAIL]);

  always @(*) begin
    for (p = 0; p <= NUM_PHASE; p = p + 1) begin
      below[p] = 1'b0;
      for (q = 0; q < p; q = q + 1) begin
        below[p] = below[p] || open_need[q];
      end
    end
  end

  // one phase per cycle; the end of a frame rides with its last close
  assign work = head_valid && !key_wait;
  assign has_cells = (owned != {NCELL_W{1'b0}});
  assign spec_done = has_cells ? abort_grant : 1'b1;
  assign close_done = !key_now &&
      (close_ok ? desc_grant : has_cells ? abort_grant : (!drop_case || drop_ready));
  assign end_drop = !frame_entry_now && rec_end_drop;
  assign end_done = !key_now && (!end_drop || drop_ready);
  assign spec_step = work && first[PH_SPEC] && spec_done;
  assign close_step = work && first[PH_CLOSE] && close_done;
  assign end_step = work && first[PH_END] && end_done;
  assign end_merge = close_step && rec_end_valid && (frame_entry_now || !rec_end_drop);

  // A grant or a write comes only with its own request, so only the phase
  // register waits for the grants. A pop phase is never the last of a
  // record, so the late pop grant reaches no head pop.
  assign step_done = wr_done || spec_step || close_step || end_step;
  assign done = step_done || pop_grant || pop_empty;

  // A record is popped when nothing is left of it, or with done when the
  // current phase is its last. No pop phase is ever the last, so done stands
  // for step_done there, and the phase register waits for done and not for
  // head_pop, which also drives the queue.
  assign idle_pop = work && !any_open;
  assign last_step = work && (!later ||
      (first[PH_CLOSE] && rec_end_valid && (frame_entry_now || !rec_end_drop)));

  always @(*) begin
    pop_req = work && pop_phase;
    wr_req = work && write_phase;
    wr_cell = cur_cell;
    wr_data = first[PH_TAIL] ? {{(CELL_W - BEAT_W) {1'b0}}, rec_tail_data} : rec_cell_data;
    wr_next = first[PH_TAIL] ? cur_cell : next_cell;
    desc_req = work && first[PH_CLOSE] && !key_now && close_ok;
    abort_req = work && has_cells &&
        (first[PH_SPEC] || (first[PH_CLOSE] && !key_now && !close_ok && (!drop_case || drop_ready)));
    drop_valid = work && !key_now &&
        ((first[PH_CLOSE] && !close_ok && drop_case && (has_cells ? abort_grant : drop_ready)) ||
         (first[PH_END] && end_drop && drop_ready));
    if (first[PH_END]) begin
      drop_reason = rec_end_reason;
      drop_source = source;
    end else begin
      drop_reason = (rec_close_reason != RSN_NONE) ? rec_close_reason : RSN_ROQ_FULL;
      drop_source = keyed_now ? key_info[KEY_SRC_LSB+:PORT_W] : source;
    end
    head_pop = idle_pop || (done && last_step);
  end

  // descriptor of the stored chain
  wire is_native;
  wire [BUS_W-1:0] desc_bus;
  wire desc_pdu;

  assign is_native = (key_info[KEY_SRC_LSB+:PORT_W] < PORT_ETH0);
  assign desc_pdu = (rec_close_kind == KIND_PDU);
  assign desc_bus = is_native ? key_info[KEY_SRC_LSB+:BUS_W] : key_info[KEY_CAN_BUS_LSB+:BUS_W];
  assign desc_handle = head_cell;
  assign desc_data = {
    stamp32_info,
    desc_pdu ? flags_info[2] : 1'b0,
    desc_pdu ? flags_info[1] : 1'b0,
    desc_pdu ? flags_info[0] : 1'b0,
    desc_pdu ? key_info[KEY_CAN_ID_LSB+:CAN_ID_W] : {CAN_ID_W{1'b0}},
    desc_pdu ? key_info[KEY_CAN_IDE_BIT] : 1'b0,
    desc_pdu ? desc_bus : {BUS_W{1'b0}},
    rec_close_kind,
    rec_close_len
  };
  assign abort_handle = head_cell;
  assign abort_ncell = owned;

  wire chain_reset;
  wire end_now;

  assign chain_reset = spec_step || close_step;
  assign end_now = end_step || end_merge;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_from <= {(NUM_PHASE + 1) {1'b1}};
      key_done <= 1'b0;
      end_block <= 1'b0;
      head_cell <= {CELL_IDX_W{1'b0}};
      head_ok <= 1'b0;
      cur_cell <= {CELL_IDX_W{1'b0}};
      cur_ok <= 1'b0;
      next_cell <= {CELL_IDX_W{1'b0}};
      next_ok <= 1'b0;
      owned <= {NCELL_W{1'b0}};
      dead <= 1'b0;
      keyed <= 1'b0;
      entry <= 1'b0;
      saved_key <= {KEY_W{1'b0}};
      saved_flags <= 3'd0;
      saved_stamp32 <= 32'd0;
      frame_entry <= 1'b0;
      pdu_valid <= 1'b0;
      pdu_handle_valid <= 1'b0;
      pdu_handle <= {CELL_IDX_W{1'b0}};
      pdu_len <= {LEN_W{1'b0}};
      pdu_reason <= RSN_NONE;
      end_valid <= 1'b0;
      end_reason <= RSN_NONE;
      end_stamp <= {STAMP_W{1'b0}};
    end else begin
      pdu_valid <= 1'b0;
      end_valid <= 1'b0;
      end_block <= 1'b0;

      // record progress
      if (head_pop) begin
        key_done <= 1'b0;
      end else if (key_now) begin
        key_done <= 1'b1;
      end
      if (idle_pop) begin
        phase_from <= {(NUM_PHASE + 1) {1'b1}};
      end else if (done) begin
        phase_from <= last_step ? {(NUM_PHASE + 1) {1'b1}} : below;
      end

      // key
      if (key_now) begin
        keyed <= 1'b1;
        entry <= room;
        if (!room) begin
          dead <= 1'b1;
        end
      end
      if (head_valid && rec_key_load) begin
        saved_key <= rec_key;
        saved_flags <= rec_key_flags;
        saved_stamp32 <= rec_key_stamp32;
      end
      frame_entry <= frame_entry_next;

      // cells. A grant comes only in a pop phase, so the cells load on the
      // grant alone and not on done.
      if (pop_grant) begin
        owned <= owned + 1'b1;
        if (first[PH_NEXT]) begin
          next_cell <= pop_cell;
          next_ok   <= 1'b1;
        end else begin
          cur_cell <= pop_cell;
          cur_ok   <= first[PH_CUR];
        end
        if (!head_ok) begin
          head_cell <= pop_cell;
        end
        head_ok <= 1'b1;
      end
      if (pop_empty) begin
        dead <= 1'b1;
      end
      if (wr_done && first[PH_WRITE]) begin
        cur_cell <= next_cell;
        cur_ok   <= next_ok;
        next_ok  <= 1'b0;
      end
      if (wr_done && first[PH_TAIL]) begin
        cur_ok <= 1'b0;
      end

      // close. The message fields follow every record with a close, so only
      // pdu_valid hangs on the phase and its grant.
      if (close_step && (close_ok || !drop_case)) begin
        pdu_valid <= 1'b1;
      end
      if (head_valid && rec_close_valid) begin
        pdu_handle_valid <= close_ok;
        pdu_handle <= close_ok ? head_cell : {CELL_IDX_W{1'b0}};
        pdu_len <= rec_close_len;
        if (close_ok) begin
          pdu_reason <= RSN_NONE;
        end else begin
          pdu_reason <= (rec_close_reason != RSN_NONE) ? rec_close_reason : RSN_BUF_FULL;
        end
      end
      if (chain_reset) begin
        head_ok <= 1'b0;
        cur_ok <= 1'b0;
        next_ok <= 1'b0;
        owned <= {NCELL_W{1'b0}};
        dead <= 1'b0;
        keyed <= 1'b0;
        entry <= 1'b0;
      end

      // end of frame, its fields taken from every end record on offer
      if (end_now) begin
        frame_entry <= 1'b0;
        if (frame_entry_now) begin
          end_valid <= 1'b1;
          end_block <= 1'b1;
        end
      end
      if (rec_end_valid) begin
        end_reason <= rec_end_reason;
        end_stamp  <= rec_end_stamp;
      end
    end
  end

endmodule
