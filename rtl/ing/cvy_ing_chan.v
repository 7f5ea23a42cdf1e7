module cvy_ing_chan (
    clk,
    rst_n,
    source,
    rec_valid,
    rec_spec_abort,
    rec_key_valid,
    rec_key,
    rec_key_stamp,
    rec_key_frac,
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
    rec_free,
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
    key_frac,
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

  parameter DEPTH = 32;

  localparam FREE_W = $clog2(DEPTH) + 1;
  localparam CTRL_W = 9 + REASON_W;
  localparam REC_W = 1 + 1 + KEY_W + STAMP_W + FRAC_W + 3 + 32 + 1 + 1 + CELL_W + 1 + BEAT_W + 1 + 1 + LEN_W + REASON_W + 1 + REASON_W + STAMP_W + 1 + 1;

  input wire clk;
  input wire rst_n;
  input wire [PORT_W-1:0] source;
  input wire rec_valid;
  input wire rec_spec_abort;
  input wire rec_key_valid;
  input wire [KEY_W-1:0] rec_key;
  input wire [STAMP_W-1:0] rec_key_stamp;
  input wire [FRAC_W-1:0] rec_key_frac;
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
  output wire [FREE_W-1:0] rec_free;
  input wire room;
  output wire pop_req;
  input wire pop_grant;
  input wire pop_empty;
  input wire [CELL_IDX_W-1:0] pop_cell;
  output wire wr_req;
  input wire wr_done;
  output wire [CELL_IDX_W-1:0] wr_cell;
  output wire [CELL_W-1:0] wr_data;
  output wire [CELL_IDX_W-1:0] wr_next;
  output wire desc_req;
  input wire desc_grant;
  output wire [CELL_IDX_W-1:0] desc_handle;
  output wire [DESC_W-1:0] desc_data;
  output wire abort_req;
  input wire abort_grant;
  output wire [CELL_IDX_W-1:0] abort_handle;
  output wire [NCELL_W-1:0] abort_ncell;
  output wire drop_valid;
  input wire drop_ready;
  output wire [REASON_W-1:0] drop_reason;
  output wire [PORT_W-1:0] drop_source;
  output wire key_valid;
  output wire [KEY_W-1:0] key;
  output wire [STAMP_W-1:0] key_stamp;
  output wire [FRAC_W-1:0] key_frac;
  output wire pdu_valid;
  output wire pdu_handle_valid;
  output wire [CELL_IDX_W-1:0] pdu_handle;
  output wire [LEN_W-1:0] pdu_len;
  output wire [REASON_W-1:0] pdu_reason;
  output wire end_valid;
  output wire [REASON_W-1:0] end_reason;
  output wire [STAMP_W-1:0] end_stamp;

  wire head_valid;
  wire head_pop;
  wire [REC_W-1:0] push_data;
  wire [REC_W-1:0] head_data;
  wire head_spec_abort;
  wire head_key_valid;
  wire head_key_load;
  wire [KEY_W-1:0] head_key;
  wire [STAMP_W-1:0] head_key_stamp;
  wire [FRAC_W-1:0] head_key_frac;
  wire [2:0] head_key_flags;
  wire [31:0] head_key_stamp32;
  wire head_cell_valid;
  wire head_cell_last;
  wire [CELL_W-1:0] head_cell_data;
  wire head_tail_valid;
  wire [BEAT_W-1:0] head_tail_data;
  wire head_close_valid;
  wire head_close_kind;
  wire [LEN_W-1:0] head_close_len;
  wire [REASON_W-1:0] head_close_reason;
  wire head_end_valid;
  wire [REASON_W-1:0] head_end_reason;
  wire [STAMP_W-1:0] head_end_stamp;
  wire head_end_drop;

  // The fields that steer the store sit in the low bits, which the queue
  // hands out from registers. The key bit is carried twice, so the wide load
  // of the saved key has a register of its own.
  assign push_data = {
    rec_key,
    rec_key_stamp,
    rec_key_frac,
    rec_key_flags,
    rec_key_stamp32,
    rec_cell_data,
    rec_tail_data,
    rec_close_kind,
    rec_close_len,
    rec_end_reason,
    rec_end_stamp,
    rec_spec_abort,
    rec_key_valid,
    rec_key_valid,
    rec_cell_valid,
    rec_cell_last,
    rec_tail_valid,
    rec_close_valid,
    rec_close_reason,
    rec_end_valid,
    rec_end_drop
  };
  assign {head_key, head_key_stamp, head_key_frac, head_key_flags, head_key_stamp32, head_cell_data, head_tail_data, head_close_kind, head_close_len, head_end_reason, head_end_stamp, head_spec_abort, head_key_valid, head_key_load, head_cell_valid, head_cell_last, head_tail_valid, head_close_valid, head_close_reason, head_end_valid, head_end_drop} = head_data;

  assign key_frac = head_key_frac;

  cvy_ing_fifo #(
      .DEPTH (DEPTH),
      .WIDTH (REC_W),
      .HEAD_W(CTRL_W)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(rec_valid),
      .push_data(push_data),
      .pop(head_pop),
      .head_valid(head_valid),
      .head_data(head_data),
      .free(rec_free)
  );

  cvy_ing_store u_store (
      .clk(clk),
      .rst_n(rst_n),
      .source(source),
      .head_valid(head_valid),
      .head_pop(head_pop),
      .rec_spec_abort(head_spec_abort),
      .rec_key_valid(head_key_valid),
      .rec_key_load(head_key_load),
      .rec_key(head_key),
      .rec_key_stamp(head_key_stamp),
      .rec_key_flags(head_key_flags),
      .rec_key_stamp32(head_key_stamp32),
      .rec_cell_valid(head_cell_valid),
      .rec_cell_last(head_cell_last),
      .rec_cell_data(head_cell_data),
      .rec_tail_valid(head_tail_valid),
      .rec_tail_data(head_tail_data),
      .rec_close_valid(head_close_valid),
      .rec_close_kind(head_close_kind),
      .rec_close_len(head_close_len),
      .rec_close_reason(head_close_reason),
      .rec_end_valid(head_end_valid),
      .rec_end_reason(head_end_reason),
      .rec_end_stamp(head_end_stamp),
      .rec_end_drop(head_end_drop),
      .room(room),
      .pop_req(pop_req),
      .pop_grant(pop_grant),
      .pop_empty(pop_empty),
      .pop_cell(pop_cell),
      .wr_req(wr_req),
      .wr_done(wr_done),
      .wr_cell(wr_cell),
      .wr_data(wr_data),
      .wr_next(wr_next),
      .desc_req(desc_req),
      .desc_grant(desc_grant),
      .desc_handle(desc_handle),
      .desc_data(desc_data),
      .abort_req(abort_req),
      .abort_grant(abort_grant),
      .abort_handle(abort_handle),
      .abort_ncell(abort_ncell),
      .drop_valid(drop_valid),
      .drop_ready(drop_ready),
      .drop_reason(drop_reason),
      .drop_source(drop_source),
      .key_valid(key_valid),
      .key(key),
      .key_stamp(key_stamp),
      .pdu_valid(pdu_valid),
      .pdu_handle_valid(pdu_handle_valid),
      .pdu_handle(pdu_handle),
      .pdu_len(pdu_len),
      .pdu_reason(pdu_reason),
      .end_valid(end_valid),
      .end_reason(end_reason),
      .end_stamp(end_stamp)
  );

endmodule
