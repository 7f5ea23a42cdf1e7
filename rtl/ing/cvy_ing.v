module cvy_ing (
    clk,
    rst_n,
    init_done,
    eth_rx_tdata,
    eth_rx_tkeep,
    eth_rx_tvalid,
    eth_rx_tready,
    eth_rx_tlast,
    eth_rx_tuser,
    can_rx_valid,
    can_rx_ready,
    can_rx_data,
    can_rx_last,
    can_rx_id,
    can_rx_ide,
    can_rx_fdf,
    can_rx_brs,
    can_rx_esi,
    can_rx_dlc,
    can_rx_stamp,
    time_ns,
    time_frac,
    time_step,
    epoch,
    cfg_tun_etype,
    cfg_tun_udp_port,
    cfg_tun_etype_en,
    cfg_tun_udp_en,
    buf_free_valid,
    buf_free_cell,
    ing_free_pop,
    ing_cell_wr_valid,
    ing_cell_wr_ready,
    ing_cell_wr_cell,
    ing_cell_wr_data,
    ing_cell_wr_next,
    ing_desc_wr_valid,
    ing_desc_wr_handle,
    ing_desc_wr_data,
    ing_abort_valid,
    ing_abort_ready,
    ing_abort_handle,
    ing_abort_ncell,
    ing_key_valid,
    ing_key,
    ing_key_stamp,
    ing_key_frac,
    ing_pdu_valid,
    ing_pdu_handle_valid,
    ing_pdu_handle,
    ing_pdu_len,
    ing_pdu_reason,
    ing_end_valid,
    ing_end_reason,
    ing_end_stamp,
    sta_room,
    ing_drop_valid,
    ing_drop_reason,
    ing_drop_source
);

  `include "cvy_defs.vh"

  localparam QUEUE_DEPTH = 32;
  localparam FREE_W = 6;

  input wire clk;
  input wire rst_n;
  input wire init_done;
  input wire [NUM_ETH*BEAT_W-1:0] eth_rx_tdata;
  input wire [NUM_ETH*KEEP_W-1:0] eth_rx_tkeep;
  input wire [NUM_ETH-1:0] eth_rx_tvalid;
  output wire [NUM_ETH-1:0] eth_rx_tready;
  input wire [NUM_ETH-1:0] eth_rx_tlast;
  input wire [NUM_ETH-1:0] eth_rx_tuser;
  input wire [NUM_CAN-1:0] can_rx_valid;
  output wire [NUM_CAN-1:0] can_rx_ready;
  input wire [NUM_CAN*BEAT_W-1:0] can_rx_data;
  input wire [NUM_CAN-1:0] can_rx_last;
  input wire [NUM_CAN*CAN_ID_W-1:0] can_rx_id;
  input wire [NUM_CAN-1:0] can_rx_ide;
  input wire [NUM_CAN-1:0] can_rx_fdf;
  input wire [NUM_CAN-1:0] can_rx_brs;
  input wire [NUM_CAN-1:0] can_rx_esi;
  input wire [NUM_CAN*DLC_W-1:0] can_rx_dlc;
  input wire [NUM_CAN*TIME_W-1:0] can_rx_stamp;
  input wire [TIME_W-1:0] time_ns;
  input wire [FRAC_W-1:0] time_frac;
  input wire time_step;
  output reg [EPOCH_W-1:0] epoch;
  input wire [15:0] cfg_tun_etype;
  input wire [15:0] cfg_tun_udp_port;
  input wire cfg_tun_etype_en;
  input wire cfg_tun_udp_en;
  input wire buf_free_valid;
  input wire [CELL_IDX_W-1:0] buf_free_cell;
  output wire ing_free_pop;
  output wire ing_cell_wr_valid;
  input wire ing_cell_wr_ready;
  output wire [CELL_IDX_W-1:0] ing_cell_wr_cell;
  output wire [CELL_W-1:0] ing_cell_wr_data;
  output wire [CELL_IDX_W-1:0] ing_cell_wr_next;
  output wire ing_desc_wr_valid;
  output wire [CELL_IDX_W-1:0] ing_desc_wr_handle;
  output wire [DESC_W-1:0] ing_desc_wr_data;
  output wire ing_abort_valid;
  input wire ing_abort_ready;
  output wire [CELL_IDX_W-1:0] ing_abort_handle;
  output wire [NCELL_W-1:0] ing_abort_ncell;
  output wire [NUM_CHAN-1:0] ing_key_valid;
  output wire [NUM_CHAN*KEY_W-1:0] ing_key;
  output wire [NUM_CHAN*STAMP_W-1:0] ing_key_stamp;
  output wire [NUM_CHAN*FRAC_W-1:0] ing_key_frac;
  output wire [NUM_CHAN-1:0] ing_pdu_valid;
  output wire [NUM_CHAN-1:0] ing_pdu_handle_valid;
  output wire [NUM_CHAN*CELL_IDX_W-1:0] ing_pdu_handle;
  output wire [NUM_CHAN*LEN_W-1:0] ing_pdu_len;
  output wire [NUM_CHAN*REASON_W-1:0] ing_pdu_reason;
  output wire [NUM_CHAN-1:0] ing_end_valid;
  output wire [NUM_CHAN*REASON_W-1:0] ing_end_reason;
  output wire [NUM_CHAN*STAMP_W-1:0] ing_end_stamp;
  input wire [NUM_CHAN-1:0] sta_room;
  output wire ing_drop_valid;
  output wire [REASON_W-1:0] ing_drop_reason;
  output wire [PORT_W-1:0] ing_drop_source;

  // step epoch
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch <= {EPOCH_W{1'b0}};
    end else if (time_step) begin
      epoch <= epoch + 1'b1;
    end
  end

  // records from the receive front ends, one queue per channel
  wire [NUM_CHAN-1:0] rec_valid;
  wire [NUM_CHAN-1:0] rec_spec_abort;
  wire [NUM_CHAN-1:0] rec_key_valid;
  wire [NUM_CHAN*KEY_W-1:0] rec_key;
  wire [NUM_CHAN*STAMP_W-1:0] rec_key_stamp;
  wire [NUM_CHAN*FRAC_W-1:0] rec_key_frac;
  wire [NUM_CHAN*3-1:0] rec_key_flags;
  wire [NUM_CHAN*32-1:0] rec_key_stamp32;
  wire [NUM_CHAN-1:0] rec_cell_valid;
  wire [NUM_CHAN-1:0] rec_cell_last;
  wire [NUM_CHAN*CELL_W-1:0] rec_cell_data;
  wire [NUM_CHAN-1:0] rec_tail_valid;
  wire [NUM_CHAN*BEAT_W-1:0] rec_tail_data;
  wire [NUM_CHAN-1:0] rec_close_valid;
  wire [NUM_CHAN-1:0] rec_close_kind;
  wire [NUM_CHAN*LEN_W-1:0] rec_close_len;
  wire [NUM_CHAN*REASON_W-1:0] rec_close_reason;
  wire [NUM_CHAN-1:0] rec_end_valid;
  wire [NUM_CHAN*REASON_W-1:0] rec_end_reason;
  wire [NUM_CHAN*STAMP_W-1:0] rec_end_stamp;
  wire [NUM_CHAN-1:0] rec_end_drop;
  wire [NUM_CHAN*FREE_W-1:0] rec_free;
  wire [NUM_ETH-1:0] shed_drop;

  genvar g;

  generate
    for (g = 0; g < NUM_ETH; g = g + 1) begin : g_eth
      cvy_ing_eth u_eth (
          .clk(clk),
          .rst_n(rst_n),
          .init_done(init_done),
          .source(PORT_ETH0[PORT_W-1:0] + g[PORT_W-1:0]),
          .cfg_tun_etype(cfg_tun_etype),
          .cfg_tun_udp_port(cfg_tun_udp_port),
          .cfg_tun_etype_en(cfg_tun_etype_en),
          .cfg_tun_udp_en(cfg_tun_udp_en),
          .rx_tdata(eth_rx_tdata[g*BEAT_W+:BEAT_W]),
          .rx_tkeep(eth_rx_tkeep[g*KEEP_W+:KEEP_W]),
          .rx_tvalid(eth_rx_tvalid[g]),
          .rx_tready(eth_rx_tready[g]),
          .rx_tlast(eth_rx_tlast[g]),
          .rx_tuser(eth_rx_tuser[g]),
          .time_ns(time_ns),
          .time_frac(time_frac),
          .epoch(epoch),
          .rec_free(rec_free[g*FREE_W+:FREE_W]),
          .rec_valid(rec_valid[g]),
          .rec_spec_abort(rec_spec_abort[g]),
          .rec_key_valid(rec_key_valid[g]),
          .rec_key(rec_key[g*KEY_W+:KEY_W]),
          .rec_key_stamp(rec_key_stamp[g*STAMP_W+:STAMP_W]),
          .rec_key_frac(rec_key_frac[g*FRAC_W+:FRAC_W]),
          .rec_key_flags(rec_key_flags[g*3+:3]),
          .rec_key_stamp32(rec_key_stamp32[g*32+:32]),
          .rec_cell_valid(rec_cell_valid[g]),
          .rec_cell_last(rec_cell_last[g]),
          .rec_cell_data(rec_cell_data[g*CELL_W+:CELL_W]),
          .rec_tail_valid(rec_tail_valid[g]),
          .rec_tail_data(rec_tail_data[g*BEAT_W+:BEAT_W]),
          .rec_close_valid(rec_close_valid[g]),
          .rec_close_kind(rec_close_kind[g]),
          .rec_close_len(rec_close_len[g*LEN_W+:LEN_W]),
          .rec_close_reason(rec_close_reason[g*REASON_W+:REASON_W]),
          .rec_end_valid(rec_end_valid[g]),
          .rec_end_reason(rec_end_reason[g*REASON_W+:REASON_W]),
          .rec_end_stamp(rec_end_stamp[g*STAMP_W+:STAMP_W]),
          .rec_end_drop(rec_end_drop[g]),
          .shed_drop(shed_drop[g])
      );
    end
  endgenerate

  cvy_ing_can u_can (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .can_rx_valid(can_rx_valid),
      .can_rx_ready(can_rx_ready),
      .can_rx_data(can_rx_data),
      .can_rx_last(can_rx_last),
      .can_rx_id(can_rx_id),
      .can_rx_ide(can_rx_ide),
      .can_rx_fdf(can_rx_fdf),
      .can_rx_brs(can_rx_brs),
      .can_rx_esi(can_rx_esi),
      .can_rx_dlc(can_rx_dlc),
      .can_rx_stamp(can_rx_stamp),
      .time_ns(time_ns),
      .epoch(epoch),
      .rec_free(rec_free[CHAN_CAN*FREE_W+:FREE_W]),
      .rec_valid(rec_valid[CHAN_CAN]),
      .rec_key_valid(rec_key_valid[CHAN_CAN]),
      .rec_key(rec_key[CHAN_CAN*KEY_W+:KEY_W]),
      .rec_key_stamp(rec_key_stamp[CHAN_CAN*STAMP_W+:STAMP_W]),
      .rec_key_frac(rec_key_frac[CHAN_CAN*FRAC_W+:FRAC_W]),
      .rec_key_flags(rec_key_flags[CHAN_CAN*3+:3]),
      .rec_key_stamp32(rec_key_stamp32[CHAN_CAN*32+:32]),
      .rec_cell_valid(rec_cell_valid[CHAN_CAN]),
      .rec_cell_last(rec_cell_last[CHAN_CAN]),
      .rec_cell_data(rec_cell_data[CHAN_CAN*CELL_W+:CELL_W]),
      .rec_close_valid(rec_close_valid[CHAN_CAN]),
      .rec_close_len(rec_close_len[CHAN_CAN*LEN_W+:LEN_W]),
      .rec_close_reason(rec_close_reason[CHAN_CAN*REASON_W+:REASON_W]),
      .rec_end_valid(rec_end_valid[CHAN_CAN]),
      .rec_end_reason(rec_end_reason[CHAN_CAN*REASON_W+:REASON_W]),
      .rec_end_stamp(rec_end_stamp[CHAN_CAN*STAMP_W+:STAMP_W])
  );

  assign rec_spec_abort[CHAN_CAN] = 1'b0;
  assign rec_tail_valid[CHAN_CAN] = 1'b0;
  assign rec_tail_data[CHAN_CAN*BEAT_W+:BEAT_W] = {BEAT_W{1'b0}};
  assign rec_close_kind[CHAN_CAN] = KIND_PDU;
  assign rec_end_drop[CHAN_CAN] = 1'b0;

  // per channel stores
  wire [NUM_CHAN-1:0] pop_req;
  wire [NUM_CHAN-1:0] pop_grant;
  wire [NUM_CHAN-1:0] pop_empty;
  wire [NUM_CHAN-1:0] wr_req;
  wire [NUM_CHAN-1:0] wr_done;
  wire [NUM_CHAN*CELL_IDX_W-1:0] wr_cell;
  wire [NUM_CHAN*CELL_W-1:0] wr_data;
  wire [NUM_CHAN*CELL_IDX_W-1:0] wr_next;
  wire [NUM_CHAN-1:0] desc_req;
  wire [NUM_CHAN-1:0] desc_grant;
  wire [NUM_CHAN*CELL_IDX_W-1:0] desc_handle;
  wire [NUM_CHAN*DESC_W-1:0] desc_data;
  wire [NUM_CHAN-1:0] abort_req;
  wire [NUM_CHAN-1:0] abort_grant;
  wire [NUM_CHAN*CELL_IDX_W-1:0] abort_handle;
  wire [NUM_CHAN*NCELL_W-1:0] abort_ncell;
  wire [NUM_CHAN-1:0] drop_valid;
  wire [NUM_CHAN-1:0] drop_ready;
  wire [NUM_CHAN*REASON_W-1:0] drop_reason;
  wire [NUM_CHAN*PORT_W-1:0] drop_source;

  generate
    for (g = 0; g < NUM_CHAN; g = g + 1) begin : g_chan
      cvy_ing_chan #(
          .DEPTH(QUEUE_DEPTH)
      ) u_chan (
          .clk(clk),
          .rst_n(rst_n),
          .source((g == CHAN_CAN) ? {PORT_W{1'b0}} : (PORT_ETH0[PORT_W-1:0] + g[PORT_W-1:0])),
          .rec_valid(rec_valid[g]),
          .rec_spec_abort(rec_spec_abort[g]),
          .rec_key_valid(rec_key_valid[g]),
          .rec_key(rec_key[g*KEY_W+:KEY_W]),
          .rec_key_stamp(rec_key_stamp[g*STAMP_W+:STAMP_W]),
          .rec_key_frac(rec_key_frac[g*FRAC_W+:FRAC_W]),
          .rec_key_flags(rec_key_flags[g*3+:3]),
          .rec_key_stamp32(rec_key_stamp32[g*32+:32]),
          .rec_cell_valid(rec_cell_valid[g]),
          .rec_cell_last(rec_cell_last[g]),
          .rec_cell_data(rec_cell_data[g*CELL_W+:CELL_W]),
          .rec_tail_valid(rec_tail_valid[g]),
          .rec_tail_data(rec_tail_data[g*BEAT_W+:BEAT_W]),
          .rec_close_valid(rec_close_valid[g]),
          .rec_close_kind(rec_close_kind[g]),
          .rec_close_len(rec_close_len[g*LEN_W+:LEN_W]),
          .rec_close_reason(rec_close_reason[g*REASON_W+:REASON_W]),
          .rec_end_valid(rec_end_valid[g]),
          .rec_end_reason(rec_end_reason[g*REASON_W+:REASON_W]),
          .rec_end_stamp(rec_end_stamp[g*STAMP_W+:STAMP_W]),
          .rec_end_drop(rec_end_drop[g]),
          .rec_free(rec_free[g*FREE_W+:FREE_W]),
          .room(sta_room[g]),
          .pop_req(pop_req[g]),
          .pop_grant(pop_grant[g]),
          .pop_empty(pop_empty[g]),
          .pop_cell(buf_free_cell),
          .wr_req(wr_req[g]),
          .wr_done(wr_done[g]),
          .wr_cell(wr_cell[g*CELL_IDX_W+:CELL_IDX_W]),
          .wr_data(wr_data[g*CELL_W+:CELL_W]),
          .wr_next(wr_next[g*CELL_IDX_W+:CELL_IDX_W]),
          .desc_req(desc_req[g]),
          .desc_grant(desc_grant[g]),
          .desc_handle(desc_handle[g*CELL_IDX_W+:CELL_IDX_W]),
          .desc_data(desc_data[g*DESC_W+:DESC_W]),
          .abort_req(abort_req[g]),
          .abort_grant(abort_grant[g]),
          .abort_handle(abort_handle[g*CELL_IDX_W+:CELL_IDX_W]),
          .abort_ncell(abort_ncell[g*NCELL_W+:NCELL_W]),
          .drop_valid(drop_valid[g]),
          .drop_ready(drop_ready[g]),
          .drop_reason(drop_reason[g*REASON_W+:REASON_W]),
          .drop_source(drop_source[g*PORT_W+:PORT_W]),
          .key_valid(ing_key_valid[g]),
          .key(ing_key[g*KEY_W+:KEY_W]),
          .key_stamp(ing_key_stamp[g*STAMP_W+:STAMP_W]),
          .key_frac(ing_key_frac[g*FRAC_W+:FRAC_W]),
          .pdu_valid(ing_pdu_valid[g]),
          .pdu_handle_valid(ing_pdu_handle_valid[g]),
          .pdu_handle(ing_pdu_handle[g*CELL_IDX_W+:CELL_IDX_W]),
          .pdu_len(ing_pdu_len[g*LEN_W+:LEN_W]),
          .pdu_reason(ing_pdu_reason[g*REASON_W+:REASON_W]),
          .end_valid(ing_end_valid[g]),
          .end_reason(ing_end_reason[g*REASON_W+:REASON_W]),
          .end_stamp(ing_end_stamp[g*STAMP_W+:STAMP_W])
      );
    end
  endgenerate

  // shared buffer ports
  cvy_ing_res u_res (
      .clk(clk),
      .rst_n(rst_n),
      .pop_req(pop_req),
      .pop_grant(pop_grant),
      .pop_empty(pop_empty),
      .buf_free_valid(buf_free_valid),
      .ing_free_pop(ing_free_pop),
      .wr_req(wr_req),
      .wr_done(wr_done),
      .wr_cell(wr_cell),
      .wr_data(wr_data),
      .wr_next(wr_next),
      .ing_cell_wr_valid(ing_cell_wr_valid),
      .ing_cell_wr_ready(ing_cell_wr_ready),
      .ing_cell_wr_cell(ing_cell_wr_cell),
      .ing_cell_wr_data(ing_cell_wr_data),
      .ing_cell_wr_next(ing_cell_wr_next),
      .desc_req(desc_req),
      .desc_grant(desc_grant),
      .desc_handle(desc_handle),
      .desc_data(desc_data),
      .ing_desc_wr_valid(ing_desc_wr_valid),
      .ing_desc_wr_handle(ing_desc_wr_handle),
      .ing_desc_wr_data(ing_desc_wr_data),
      .abort_req(abort_req),
      .abort_grant(abort_grant),
      .abort_handle(abort_handle),
      .abort_ncell(abort_ncell),
      .ing_abort_valid(ing_abort_valid),
      .ing_abort_ready(ing_abort_ready),
      .ing_abort_handle(ing_abort_handle),
      .ing_abort_ncell(ing_abort_ncell)
  );

  cvy_ing_drop u_drop (
      .clk(clk),
      .rst_n(rst_n),
      .chan_drop_valid(drop_valid),
      .chan_drop_ready(drop_ready),
      .chan_drop_reason(drop_reason),
      .chan_drop_source(drop_source),
      .shed_drop(shed_drop),
      .ing_drop_valid(ing_drop_valid),
      .ing_drop_reason(ing_drop_reason),
      .ing_drop_source(ing_drop_source)
  );

endmodule
