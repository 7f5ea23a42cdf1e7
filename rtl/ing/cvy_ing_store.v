module cvy_ing_store (
    clk,
    rst_n,
    source,
    head_valid,
    head_pop,
    rec_spec_abort,
    rec_key_valid,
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
  wire key_now;
  wire key_wait;
  wire key_fresh;
  wire keyed_now;
  wire entry_now;
  wire frame_entry_now;
  wire frame_entry_next;
  wire [KEY_W-1:0] key_info;
  wire [2:0] flags_info;
  wire [31:0] stamp32_info;
  wire close_ok;
  wire drop_case;
  reg [NUM_PHASE:0] need;
  wire [NUM_PHASE:0] open_need;
  reg [NUM_PHASE:0] below;
  wire [NUM_PHASE:0] first;
  reg [NUM_PHASE:0] above_first;
  reg [PHASE_W-1:0] current;
  wire later;
  reg done;
  reg end_merge;
  integer p;

  assign spec_pending = rec_spec_abort && phase_from[PH_SPEC];
  assign key_now = head_valid && rec_key_valid && !key_done && !spec_pending && !end_block;
  assign key_wait = head_valid && rec_key_valid && !key_done && !spec_pending && end_block;

  // The phases are chosen as if a key had room, which keeps the late room
  // input away from them. A cell taken in the cycle of a key that finds no
  // room is returned by the frame's abort, and a close or end waits one
  // cycle for the key's outcome.
  assign keyed_now = keyed || key_now;
  assign entry_now = entry || key_now;
  assign frame_entry_now = frame_entry || key_now;
  assign frame_entry_next = frame_entry || (key_now && room);

  // The key fields are selected by the record alone, which keeps the wide
  // selects off key_now. This differs from key_now only while a key waits
  // or a speculative abort runs, and no close or end reads the fields then.
  assign key_fresh = rec_key_valid && !key_done;
  assign key_info = key_fresh ? rec_key : saved_key;
  assign flags_info = key_fresh ? rec_key_flags : saved_flags;
  assign stamp32_info = key_fresh ? rec_key_stamp32 : saved_stamp32;

  // a key goes out only with room, in the cycle the room is seen
  assign key_valid = key_now && room;
  assign key = rec_key;
  assign key_stamp = rec_key_stamp;

  assign close_ok = keyed_now && entry_now && !dead && (rec_close_reason == RSN_NONE);
  assign drop_case = !(keyed_now && entry_now);

  always @(*) begin
    need[PH_SPEC]  = rec_spec_abort;
    need[PH_CUR]   = rec_cell_valid && !dead && !cur_ok;
    need[PH_NEXT]  = rec_cell_valid && !dead && !rec_cell_last && !next_ok;
    need[PH_WRITE] = rec_cell_valid && !dead;
    need[PH_TAIL]  = rec_tail_valid && !dead;
    need[PH_HEAD]  = rec_close_valid && close_ok && !head_ok;
    need[PH_CLOSE] = rec_close_valid;
    need[PH_END]   = rec_end_valid;
    need[PH_DONE]  = 1'b0;
  end

  // The phase is kept as the set of phases still ahead, so the current
  // phase is the first needed one of that set, and any other is later.
  assign open_need = need & phase_from;
  assign first = open_need & ~below;
  assign later = |(open_need & ~first);

  always @(*) begin
    below[0] = 1'b0;
    above_first[0] = 1'b0;
    for (p = 1; p <= NUM_PHASE; p = p + 1) begin
      below[p] = below[p-1] || open_need[p-1];
      above_first[p] = above_first[p-1] || first[p-1];
    end
    current = PH_DONE;
    for (p = 0; p < NUM_PHASE; p = p + 1) begin
      if (first[p]) begin
        current = p[PHASE_W-1:0];
      end
    end
  end

  // one phase per cycle; the end of a frame rides with its last close
  always @(*) begin
    pop_req = 1'b0;
    wr_req = 1'b0;
    wr_cell = cur_cell;
    wr_data = rec_cell_data;
    wr_next = next_cell;
    desc_req = 1'b0;
    abort_req = 1'b0;
    drop_valid = 1'b0;
    drop_reason = (rec_close_reason != RSN_NONE) ? rec_close_reason : RSN_ROQ_FULL;
    drop_source = keyed_now ? key_info[KEY_SRC_LSB+:PORT_W] : source;
    done = 1'b0;
    end_merge = 1'b0;
    if (head_valid && !key_wait) begin
      case (current)
        PH_SPEC: begin
          abort_req = (owned != {NCELL_W{1'b0}});
          done = abort_req ? abort_grant : 1'b1;
        end
        PH_CUR, PH_NEXT, PH_HEAD: begin
          pop_req = 1'b1;
          done = pop_grant || pop_empty;
        end
        PH_WRITE: begin
          wr_req = 1'b1;
          done   = wr_done;
        end
        PH_TAIL: begin
          wr_req = 1'b1;
          wr_data = {{(CELL_W - BEAT_W) {1'b0}}, rec_tail_data};
          wr_next = cur_cell;
          done = wr_done;
        end
        PH_CLOSE: begin
          if (key_now) begin
            done = 1'b0;
          end else if (close_ok) begin
            desc_req = 1'b1;
            done = desc_grant;
          end else begin
            abort_req = (owned != {NCELL_W{1'b0}}) && (!drop_case || drop_ready);
            drop_valid = drop_case && (abort_req ? abort_grant : drop_ready);
            done = (owned != {NCELL_W{1'b0}}) ? abort_grant : (!drop_case || drop_ready);
          end
          end_merge = done && rec_end_valid && (frame_entry_now || !rec_end_drop);
        end
        PH_END: begin
          if (key_now) begin
            done = 1'b0;
          end else if (!frame_entry_now && rec_end_drop) begin
            drop_valid = drop_ready;
            drop_reason = rec_end_reason;
            drop_source = source;
            done = drop_ready;
          end else begin
            done = 1'b1;
          end
        end
        default: begin
          done = 1'b0;
        end
      endcase
    end
    head_pop = head_valid && !key_wait && ((current == PH_DONE) || (done && (!later || end_merge)));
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

  assign chain_reset = done && ((current == PH_SPEC) || (current == PH_CLOSE));
  assign end_now = (done && (current == PH_END)) || end_merge;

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
        phase_from <= {(NUM_PHASE + 1) {1'b1}};
        key_done   <= 1'b0;
      end else begin
        if (key_now) begin
          key_done <= 1'b1;
        end
        if (done) begin
          phase_from <= above_first;
        end
      end

      // key
      if (key_now) begin
        keyed <= 1'b1;
        entry <= room;
        saved_key <= rec_key;
        saved_flags <= rec_key_flags;
        saved_stamp32 <= rec_key_stamp32;
        if (!room) begin
          dead <= 1'b1;
        end
      end
      frame_entry <= frame_entry_next;

      // cells
      if (done && (current == PH_CUR || current == PH_NEXT || current == PH_HEAD)) begin
        if (pop_grant) begin
          owned <= owned + 1'b1;
          if (current == PH_NEXT) begin
            next_cell <= pop_cell;
            next_ok   <= 1'b1;
          end else begin
            cur_cell <= pop_cell;
            cur_ok   <= (current == PH_CUR);
          end
          if (!head_ok) begin
            head_cell <= pop_cell;
            head_ok   <= 1'b1;
          end
        end else begin
          dead <= 1'b1;
        end
      end
      if (done && current == PH_WRITE) begin
        cur_cell <= next_cell;
        cur_ok   <= next_ok;
        next_ok  <= 1'b0;
      end
      if (done && current == PH_TAIL) begin
        cur_ok <= 1'b0;
      end

      // close. The message fields follow the record while the close waits,
      // so only pdu_valid hangs on its grant.
      if (done && current == PH_CLOSE && (close_ok || !drop_case)) begin
        pdu_valid <= 1'b1;
      end
      if (current == PH_CLOSE) begin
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
