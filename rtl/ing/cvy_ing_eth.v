module cvy_ing_eth (
    clk,
    rst_n,
    init_done,
    source,
    cfg_tun_etype,
    cfg_tun_udp_port,
    cfg_tun_etype_en,
    cfg_tun_udp_en,
    rx_tdata,
    rx_tkeep,
    rx_tvalid,
    rx_tready,
    rx_tlast,
    rx_tuser,
    time_ns,
    time_frac,
    epoch,
    rec_free,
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
    shed_drop
);

  `include "cvy_defs.vh"

  localparam INDEX_W = 9;
  localparam POS_W = 11;
  localparam FLEN_W = 13;
  localparam PLEN_W = 7;
  localparam FREE_W = 6;

  input wire clk;
  input wire rst_n;
  input wire init_done;
  input wire [PORT_W-1:0] source;
  input wire [15:0] cfg_tun_etype;
  input wire [15:0] cfg_tun_udp_port;
  input wire cfg_tun_etype_en;
  input wire cfg_tun_udp_en;
  input wire [BEAT_W-1:0] rx_tdata;
  input wire [KEEP_W-1:0] rx_tkeep;
  input wire rx_tvalid;
  output wire rx_tready;
  input wire rx_tlast;
  input wire rx_tuser;
  input wire [TIME_W-1:0] time_ns;
  input wire [FRAC_W-1:0] time_frac;
  input wire [EPOCH_W-1:0] epoch;
  input wire [FREE_W-1:0] rec_free;
  output wire rec_valid;
  output wire rec_spec_abort;
  output wire rec_key_valid;
  output wire [KEY_W-1:0] rec_key;
  output wire [STAMP_W-1:0] rec_key_stamp;
  output wire [FRAC_W-1:0] rec_key_frac;
  output wire [3-1:0] rec_key_flags;
  output wire [32-1:0] rec_key_stamp32;
  output wire rec_cell_valid;
  output wire rec_cell_last;
  output wire [CELL_W-1:0] rec_cell_data;
  output wire rec_tail_valid;
  output wire [BEAT_W-1:0] rec_tail_data;
  output wire rec_close_valid;
  output wire rec_close_kind;
  output wire [LEN_W-1:0] rec_close_len;
  output wire [REASON_W-1:0] rec_close_reason;
  output wire rec_end_valid;
  output wire [REASON_W-1:0] rec_end_reason;
  output wire [STAMP_W-1:0] rec_end_stamp;
  output wire rec_end_drop;
  output wire shed_drop;

  wire beat_valid_s1;
  wire [BEAT_W-1:0] beat_data_s1;
  wire beat_last_s1;
  wire beat_user_s1;
  wire [INDEX_W-1:0] beat_index_s1;
  wire [3:0] beat_count_s1;
  wire [STAMP_W-1:0] beat_stamp_s1;
  wire [FRAC_W-1:0] beat_frac_s1;

  wire beat_valid_s4;
  wire [BEAT_W-1:0] beat_data_s4;
  wire beat_last_s4;
  wire beat_user_s4;
  wire [INDEX_W-1:0] beat_index_s4;
  wire [STAMP_W-1:0] beat_stamp_s4;
  wire [FRAC_W-1:0] beat_frac_s4;
  wire [FLEN_W-1:0] frame_len_s4;
  wire key_valid_s4;
  wire [KEY_W-1:0] key_s4;
  wire tun_start_s4;
  wire [POS_W-1:0] tun_p0_s4;
  wire [POS_W-1:0] tun_hdr_s4;
  wire tun_udp_s4;
  wire csum_ok;

  wire beat_valid_s6;
  wire [BEAT_W-1:0] beat_data_s6;
  wire beat_last_s6;
  wire beat_user_s6;
  wire [INDEX_W-1:0] beat_index_s6;
  wire [STAMP_W-1:0] beat_stamp_s6;
  wire [FRAC_W-1:0] beat_frac_s6;
  wire [FLEN_W-1:0] frame_len_s6;
  wire key_valid_s6;
  wire [KEY_W-1:0] key_s6;
  wire tun_start_s6;
  wire tun_active_s6;
  wire tun_fail_s6;
  wire tun_tried_s6;
  wire pdu_key_valid_s6;
  wire [KEY_W-1:0] pdu_key_s6;
  wire [2:0] pdu_flags_s6;
  wire [31:0] pdu_stamp_s6;
  wire [PLEN_W-1:0] pdu_len_s6;
  wire [BEAT_W-1:0] pdu_data_s6;
  wire [KEEP_W-1:0] pdu_enable_s6;
  wire [2:0] pdu_shift_s6;
  wire [3:0] pdu_word_s6;
  wire pdu_cell0_full_s6;
  wire pdu_cell0_last_s6;
  wire pdu_cell1_last_s6;
  wire pdu_close_s6;
  wire pdu_trunc_s6;

  cvy_ing_eth_rx u_rx (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .rx_tdata(rx_tdata),
      .rx_tkeep(rx_tkeep),
      .rx_tvalid(rx_tvalid),
      .rx_tready(rx_tready),
      .rx_tlast(rx_tlast),
      .rx_tuser(rx_tuser),
      .time_ns(time_ns),
      .time_frac(time_frac),
      .epoch(epoch),
      .beat_valid_s1(beat_valid_s1),
      .beat_data_s1(beat_data_s1),
      .beat_last_s1(beat_last_s1),
      .beat_user_s1(beat_user_s1),
      .beat_index_s1(beat_index_s1),
      .beat_count_s1(beat_count_s1),
      .beat_stamp_s1(beat_stamp_s1),
      .beat_frac_s1(beat_frac_s1)
  );

  cvy_ing_eth_parse u_parse (
      .clk(clk),
      .rst_n(rst_n),
      .source(source),
      .cfg_tun_etype(cfg_tun_etype),
      .cfg_tun_udp_port(cfg_tun_udp_port),
      .cfg_tun_etype_en(cfg_tun_etype_en),
      .cfg_tun_udp_en(cfg_tun_udp_en),
      .beat_valid_s1(beat_valid_s1),
      .beat_data_s1(beat_data_s1),
      .beat_last_s1(beat_last_s1),
      .beat_user_s1(beat_user_s1),
      .beat_index_s1(beat_index_s1),
      .beat_count_s1(beat_count_s1),
      .beat_stamp_s1(beat_stamp_s1),
      .beat_frac_s1(beat_frac_s1),
      .beat_valid_s4(beat_valid_s4),
      .beat_data_s4(beat_data_s4),
      .beat_last_s4(beat_last_s4),
      .beat_user_s4(beat_user_s4),
      .beat_index_s4(beat_index_s4),
      .beat_stamp_s4(beat_stamp_s4),
      .beat_frac_s4(beat_frac_s4),
      .frame_len_s4(frame_len_s4),
      .key_valid_s4(key_valid_s4),
      .key_s4(key_s4),
      .tun_start_s4(tun_start_s4),
      .tun_p0_s4(tun_p0_s4),
      .tun_hdr_s4(tun_hdr_s4),
      .tun_udp_s4(tun_udp_s4),
      .csum_ok(csum_ok)
  );

  cvy_ing_tun u_tun (
      .clk(clk),
      .rst_n(rst_n),
      .source(source),
      .csum_ok(csum_ok),
      .beat_valid_s4(beat_valid_s4),
      .beat_data_s4(beat_data_s4),
      .beat_last_s4(beat_last_s4),
      .beat_user_s4(beat_user_s4),
      .beat_index_s4(beat_index_s4),
      .beat_stamp_s4(beat_stamp_s4),
      .beat_frac_s4(beat_frac_s4),
      .frame_len_s4(frame_len_s4),
      .key_valid_s4(key_valid_s4),
      .key_s4(key_s4),
      .tun_start_s4(tun_start_s4),
      .tun_p0_s4(tun_p0_s4),
      .tun_hdr_s4(tun_hdr_s4),
      .tun_udp_s4(tun_udp_s4),
      .beat_valid_s6(beat_valid_s6),
      .beat_data_s6(beat_data_s6),
      .beat_last_s6(beat_last_s6),
      .beat_user_s6(beat_user_s6),
      .beat_index_s6(beat_index_s6),
      .beat_stamp_s6(beat_stamp_s6),
      .beat_frac_s6(beat_frac_s6),
      .frame_len_s6(frame_len_s6),
      .key_valid_s6(key_valid_s6),
      .key_s6(key_s6),
      .tun_start_s6(tun_start_s6),
      .tun_active_s6(tun_active_s6),
      .tun_fail_s6(tun_fail_s6),
      .tun_tried_s6(tun_tried_s6),
      .pdu_key_valid_s6(pdu_key_valid_s6),
      .pdu_key_s6(pdu_key_s6),
      .pdu_flags_s6(pdu_flags_s6),
      .pdu_stamp_s6(pdu_stamp_s6),
      .pdu_len_s6(pdu_len_s6),
      .pdu_data_s6(pdu_data_s6),
      .pdu_enable_s6(pdu_enable_s6),
      .pdu_shift_s6(pdu_shift_s6),
      .pdu_word_s6(pdu_word_s6),
      .pdu_cell0_full_s6(pdu_cell0_full_s6),
      .pdu_cell0_last_s6(pdu_cell0_last_s6),
      .pdu_cell1_last_s6(pdu_cell1_last_s6),
      .pdu_close_s6(pdu_close_s6),
      .pdu_trunc_s6(pdu_trunc_s6)
  );

  cvy_ing_eth_rec u_rec (
      .clk(clk),
      .rst_n(rst_n),
      .beat_valid_s6(beat_valid_s6),
      .beat_data_s6(beat_data_s6),
      .beat_last_s6(beat_last_s6),
      .beat_user_s6(beat_user_s6),
      .beat_index_s6(beat_index_s6),
      .beat_stamp_s6(beat_stamp_s6),
      .beat_frac_s6(beat_frac_s6),
      .frame_len_s6(frame_len_s6),
      .key_valid_s6(key_valid_s6),
      .key_s6(key_s6),
      .tun_start_s6(tun_start_s6),
      .tun_active_s6(tun_active_s6),
      .tun_fail_s6(tun_fail_s6),
      .tun_tried_s6(tun_tried_s6),
      .pdu_key_valid_s6(pdu_key_valid_s6),
      .pdu_key_s6(pdu_key_s6),
      .pdu_flags_s6(pdu_flags_s6),
      .pdu_stamp_s6(pdu_stamp_s6),
      .pdu_len_s6(pdu_len_s6),
      .pdu_data_s6(pdu_data_s6),
      .pdu_enable_s6(pdu_enable_s6),
      .pdu_shift_s6(pdu_shift_s6),
      .pdu_word_s6(pdu_word_s6),
      .pdu_cell0_full_s6(pdu_cell0_full_s6),
      .pdu_cell0_last_s6(pdu_cell0_last_s6),
      .pdu_cell1_last_s6(pdu_cell1_last_s6),
      .pdu_close_s6(pdu_close_s6),
      .pdu_trunc_s6(pdu_trunc_s6),
      .rec_free(rec_free),
      .rec_valid(rec_valid),
      .rec_spec_abort(rec_spec_abort),
      .rec_key_valid(rec_key_valid),
      .rec_key(rec_key),
      .rec_key_stamp(rec_key_stamp),
      .rec_key_frac(rec_key_frac),
      .rec_key_flags(rec_key_flags),
      .rec_key_stamp32(rec_key_stamp32),
      .rec_cell_valid(rec_cell_valid),
      .rec_cell_last(rec_cell_last),
      .rec_cell_data(rec_cell_data),
      .rec_tail_valid(rec_tail_valid),
      .rec_tail_data(rec_tail_data),
      .rec_close_valid(rec_close_valid),
      .rec_close_kind(rec_close_kind),
      .rec_close_len(rec_close_len),
      .rec_close_reason(rec_close_reason),
      .rec_end_valid(rec_end_valid),
      .rec_end_reason(rec_end_reason),
      .rec_end_stamp(rec_end_stamp),
      .rec_end_drop(rec_end_drop),
      .shed_drop(shed_drop)
  );

endmodule
