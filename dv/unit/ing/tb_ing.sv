module tb_ing (
    clk,
    rst_n,
    init_done,
    can_rx_valid,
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
    cfg_tun_etype,
    cfg_tun_udp_port,
    cfg_tun_etype_en,
    cfg_tun_udp_en,
    buf_free_valid,
    buf_free_cell,
    ing_cell_wr_ready,
    ing_abort_ready,
    sta_room,
    eth0_rx_tdata,
    eth0_rx_tkeep,
    eth0_rx_tvalid,
    eth0_rx_tready,
    eth0_rx_tlast,
    eth0_rx_tuser,
    eth1_rx_tdata,
    eth1_rx_tkeep,
    eth1_rx_tvalid,
    eth1_rx_tready,
    eth1_rx_tlast,
    eth1_rx_tuser,
    eth2_rx_tdata,
    eth2_rx_tkeep,
    eth2_rx_tvalid,
    eth2_rx_tready,
    eth2_rx_tlast,
    eth2_rx_tuser,
    eth3_rx_tdata,
    eth3_rx_tkeep,
    eth3_rx_tvalid,
    eth3_rx_tready,
    eth3_rx_tlast,
    eth3_rx_tuser,
    can_rx_ready,
    epoch,
    ing_free_pop,
    ing_cell_wr_valid,
    ing_cell_wr_cell,
    ing_cell_wr_data,
    ing_cell_wr_next,
    ing_desc_wr_valid,
    ing_desc_wr_handle,
    ing_desc_wr_data,
    ing_abort_valid,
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
    ing_drop_valid,
    ing_drop_reason,
    ing_drop_source
);

  `include "cvy_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire init_done;
  input wire [NUM_CAN-1:0] can_rx_valid;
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
  input wire [15:0] cfg_tun_etype;
  input wire [15:0] cfg_tun_udp_port;
  input wire cfg_tun_etype_en;
  input wire cfg_tun_udp_en;
  input wire buf_free_valid;
  input wire [CELL_IDX_W-1:0] buf_free_cell;
  input wire ing_cell_wr_ready;
  input wire ing_abort_ready;
  input wire [NUM_CHAN-1:0] sta_room;
  input wire [BEAT_W-1:0] eth0_rx_tdata;
  input wire [KEEP_W-1:0] eth0_rx_tkeep;
  input wire eth0_rx_tvalid;
  output wire eth0_rx_tready;
  input wire eth0_rx_tlast;
  input wire eth0_rx_tuser;
  input wire [BEAT_W-1:0] eth1_rx_tdata;
  input wire [KEEP_W-1:0] eth1_rx_tkeep;
  input wire eth1_rx_tvalid;
  output wire eth1_rx_tready;
  input wire eth1_rx_tlast;
  input wire eth1_rx_tuser;
  input wire [BEAT_W-1:0] eth2_rx_tdata;
  input wire [KEEP_W-1:0] eth2_rx_tkeep;
  input wire eth2_rx_tvalid;
  output wire eth2_rx_tready;
  input wire eth2_rx_tlast;
  input wire eth2_rx_tuser;
  input wire [BEAT_W-1:0] eth3_rx_tdata;
  input wire [KEEP_W-1:0] eth3_rx_tkeep;
  input wire eth3_rx_tvalid;
  output wire eth3_rx_tready;
  input wire eth3_rx_tlast;
  input wire eth3_rx_tuser;
  output wire [NUM_CAN-1:0] can_rx_ready;
  output wire [EPOCH_W-1:0] epoch;
  output wire ing_free_pop;
  output wire ing_cell_wr_valid;
  output wire [CELL_IDX_W-1:0] ing_cell_wr_cell;
  output wire [CELL_W-1:0] ing_cell_wr_data;
  output wire [CELL_IDX_W-1:0] ing_cell_wr_next;
  output wire ing_desc_wr_valid;
  output wire [CELL_IDX_W-1:0] ing_desc_wr_handle;
  output wire [DESC_W-1:0] ing_desc_wr_data;
  output wire ing_abort_valid;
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
  output wire ing_drop_valid;
  output wire [REASON_W-1:0] ing_drop_reason;
  output wire [PORT_W-1:0] ing_drop_source;

  wire [NUM_ETH*BEAT_W-1:0] eth_rx_tdata;
  wire [NUM_ETH*KEEP_W-1:0] eth_rx_tkeep;
  wire [NUM_ETH-1:0] eth_rx_tvalid;
  wire [NUM_ETH-1:0] eth_rx_tready;
  wire [NUM_ETH-1:0] eth_rx_tlast;
  wire [NUM_ETH-1:0] eth_rx_tuser;

  assign eth_rx_tdata   = {eth3_rx_tdata, eth2_rx_tdata, eth1_rx_tdata, eth0_rx_tdata};
  assign eth_rx_tkeep   = {eth3_rx_tkeep, eth2_rx_tkeep, eth1_rx_tkeep, eth0_rx_tkeep};
  assign eth_rx_tvalid  = {eth3_rx_tvalid, eth2_rx_tvalid, eth1_rx_tvalid, eth0_rx_tvalid};
  assign eth_rx_tlast   = {eth3_rx_tlast, eth2_rx_tlast, eth1_rx_tlast, eth0_rx_tlast};
  assign eth_rx_tuser   = {eth3_rx_tuser, eth2_rx_tuser, eth1_rx_tuser, eth0_rx_tuser};
  assign eth0_rx_tready = eth_rx_tready[0];
  assign eth1_rx_tready = eth_rx_tready[1];
  assign eth2_rx_tready = eth_rx_tready[2];
  assign eth3_rx_tready = eth_rx_tready[3];

  cvy_ing u_ing (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .can_rx_valid(can_rx_valid),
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
      .time_frac(time_frac),
      .time_step(time_step),
      .cfg_tun_etype(cfg_tun_etype),
      .cfg_tun_udp_port(cfg_tun_udp_port),
      .cfg_tun_etype_en(cfg_tun_etype_en),
      .cfg_tun_udp_en(cfg_tun_udp_en),
      .buf_free_valid(buf_free_valid),
      .buf_free_cell(buf_free_cell),
      .ing_cell_wr_ready(ing_cell_wr_ready),
      .ing_abort_ready(ing_abort_ready),
      .sta_room(sta_room),
      .eth_rx_tdata(eth_rx_tdata),
      .eth_rx_tkeep(eth_rx_tkeep),
      .eth_rx_tvalid(eth_rx_tvalid),
      .eth_rx_tready(eth_rx_tready),
      .eth_rx_tlast(eth_rx_tlast),
      .eth_rx_tuser(eth_rx_tuser),
      .can_rx_ready(can_rx_ready),
      .epoch(epoch),
      .ing_free_pop(ing_free_pop),
      .ing_cell_wr_valid(ing_cell_wr_valid),
      .ing_cell_wr_cell(ing_cell_wr_cell),
      .ing_cell_wr_data(ing_cell_wr_data),
      .ing_cell_wr_next(ing_cell_wr_next),
      .ing_desc_wr_valid(ing_desc_wr_valid),
      .ing_desc_wr_handle(ing_desc_wr_handle),
      .ing_desc_wr_data(ing_desc_wr_data),
      .ing_abort_valid(ing_abort_valid),
      .ing_abort_handle(ing_abort_handle),
      .ing_abort_ncell(ing_abort_ncell),
      .ing_key_valid(ing_key_valid),
      .ing_key(ing_key),
      .ing_key_stamp(ing_key_stamp),
      .ing_key_frac(ing_key_frac),
      .ing_pdu_valid(ing_pdu_valid),
      .ing_pdu_handle_valid(ing_pdu_handle_valid),
      .ing_pdu_handle(ing_pdu_handle),
      .ing_pdu_len(ing_pdu_len),
      .ing_pdu_reason(ing_pdu_reason),
      .ing_end_valid(ing_end_valid),
      .ing_end_reason(ing_end_reason),
      .ing_end_stamp(ing_end_stamp),
      .ing_drop_valid(ing_drop_valid),
      .ing_drop_reason(ing_drop_reason),
      .ing_drop_source(ing_drop_source)
  );

endmodule
