module cvy_top (
    clk,
    rst_n,
    eth0_rx_tdata,
    eth0_rx_tkeep,
    eth0_rx_tvalid,
    eth0_rx_tready,
    eth0_rx_tlast,
    eth0_rx_tuser,
    eth0_tx_tdata,
    eth0_tx_tkeep,
    eth0_tx_tvalid,
    eth0_tx_tready,
    eth0_tx_tlast,
    eth0_tx_tuser,
    eth1_rx_tdata,
    eth1_rx_tkeep,
    eth1_rx_tvalid,
    eth1_rx_tready,
    eth1_rx_tlast,
    eth1_rx_tuser,
    eth1_tx_tdata,
    eth1_tx_tkeep,
    eth1_tx_tvalid,
    eth1_tx_tready,
    eth1_tx_tlast,
    eth1_tx_tuser,
    eth2_rx_tdata,
    eth2_rx_tkeep,
    eth2_rx_tvalid,
    eth2_rx_tready,
    eth2_rx_tlast,
    eth2_rx_tuser,
    eth2_tx_tdata,
    eth2_tx_tkeep,
    eth2_tx_tvalid,
    eth2_tx_tready,
    eth2_tx_tlast,
    eth2_tx_tuser,
    eth3_rx_tdata,
    eth3_rx_tkeep,
    eth3_rx_tvalid,
    eth3_rx_tready,
    eth3_rx_tlast,
    eth3_rx_tuser,
    eth3_tx_tdata,
    eth3_tx_tkeep,
    eth3_tx_tvalid,
    eth3_tx_tready,
    eth3_tx_tlast,
    eth3_tx_tuser,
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
    can_tx_valid,
    can_tx_ready,
    can_tx_data,
    can_tx_last,
    can_tx_error,
    can_tx_id,
    can_tx_ide,
    can_tx_fdf,
    can_tx_brs,
    can_tx_esi,
    can_tx_dlc,
    time_ns,
    time_frac,
    time_step,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pprot,
    apb_pready,
    apb_prdata,
    apb_pslverr,
    irq
);

  `include "cvy_defs.vh"
  `include "cvy_regs.vh"

  localparam ROUTE_COUNT_W = 32;

  input wire clk;
  input wire rst_n;
  input wire [BEAT_W-1:0] eth0_rx_tdata;
  input wire [KEEP_W-1:0] eth0_rx_tkeep;
  input wire eth0_rx_tvalid;
  output wire eth0_rx_tready;
  input wire eth0_rx_tlast;
  input wire eth0_rx_tuser;
  output wire [BEAT_W-1:0] eth0_tx_tdata;
  output wire [KEEP_W-1:0] eth0_tx_tkeep;
  output wire eth0_tx_tvalid;
  input wire eth0_tx_tready;
  output wire eth0_tx_tlast;
  output wire eth0_tx_tuser;
  input wire [BEAT_W-1:0] eth1_rx_tdata;
  input wire [KEEP_W-1:0] eth1_rx_tkeep;
  input wire eth1_rx_tvalid;
  output wire eth1_rx_tready;
  input wire eth1_rx_tlast;
  input wire eth1_rx_tuser;
  output wire [BEAT_W-1:0] eth1_tx_tdata;
  output wire [KEEP_W-1:0] eth1_tx_tkeep;
  output wire eth1_tx_tvalid;
  input wire eth1_tx_tready;
  output wire eth1_tx_tlast;
  output wire eth1_tx_tuser;
  input wire [BEAT_W-1:0] eth2_rx_tdata;
  input wire [KEEP_W-1:0] eth2_rx_tkeep;
  input wire eth2_rx_tvalid;
  output wire eth2_rx_tready;
  input wire eth2_rx_tlast;
  input wire eth2_rx_tuser;
  output wire [BEAT_W-1:0] eth2_tx_tdata;
  output wire [KEEP_W-1:0] eth2_tx_tkeep;
  output wire eth2_tx_tvalid;
  input wire eth2_tx_tready;
  output wire eth2_tx_tlast;
  output wire eth2_tx_tuser;
  input wire [BEAT_W-1:0] eth3_rx_tdata;
  input wire [KEEP_W-1:0] eth3_rx_tkeep;
  input wire eth3_rx_tvalid;
  output wire eth3_rx_tready;
  input wire eth3_rx_tlast;
  input wire eth3_rx_tuser;
  output wire [BEAT_W-1:0] eth3_tx_tdata;
  output wire [KEEP_W-1:0] eth3_tx_tkeep;
  output wire eth3_tx_tvalid;
  input wire eth3_tx_tready;
  output wire eth3_tx_tlast;
  output wire eth3_tx_tuser;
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
  output wire [NUM_CAN-1:0] can_tx_valid;
  input wire [NUM_CAN-1:0] can_tx_ready;
  output wire [NUM_CAN*BEAT_W-1:0] can_tx_data;
  output wire [NUM_CAN-1:0] can_tx_last;
  output wire [NUM_CAN-1:0] can_tx_error;
  output wire [NUM_CAN*CAN_ID_W-1:0] can_tx_id;
  output wire [NUM_CAN-1:0] can_tx_ide;
  output wire [NUM_CAN-1:0] can_tx_fdf;
  output wire [NUM_CAN-1:0] can_tx_brs;
  output wire [NUM_CAN-1:0] can_tx_esi;
  output wire [NUM_CAN*DLC_W-1:0] can_tx_dlc;
  input wire [TIME_W-1:0] time_ns;
  input wire [FRAC_W-1:0] time_frac;
  input wire time_step;
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [APB_ADDR_W-1:0] apb_paddr;
  input wire [32-1:0] apb_pwdata;
  input wire [4-1:0] apb_pstrb;
  input wire [3-1:0] apb_pprot;
  output wire apb_pready;
  output wire [32-1:0] apb_prdata;
  output wire apb_pslverr;
  output wire irq;

  // reset, synchronized in the register unit
  wire rst_sync_n;

  // stream buses gathered per port
  wire [NUM_ETH*BEAT_W-1:0] eth_rx_tdata;
  wire [NUM_ETH*KEEP_W-1:0] eth_rx_tkeep;
  wire [NUM_ETH-1:0] eth_rx_tvalid;
  wire [NUM_ETH-1:0] eth_rx_tready;
  wire [NUM_ETH-1:0] eth_rx_tlast;
  wire [NUM_ETH-1:0] eth_rx_tuser;
  wire [NUM_ETH*BEAT_W-1:0] eth_tx_tdata;
  wire [NUM_ETH*KEEP_W-1:0] eth_tx_tkeep;
  wire [NUM_ETH-1:0] eth_tx_tvalid;
  wire [NUM_ETH-1:0] eth_tx_tready;
  wire [NUM_ETH-1:0] eth_tx_tlast;
  wire [NUM_ETH-1:0] eth_tx_tuser;

  // initialization
  wire init_done;
  wire buf_init_done;
  wire lkp_init_done;
  wire sta_init_done;
  wire rel_init_done;
  wire egr_init_done;

  // configuration
  wire [15:0] cfg_tun_etype;
  wire [15:0] cfg_tun_udp_port;
  wire cfg_tun_etype_en;
  wire cfg_tun_udp_en;
  wire [NUM_ETH-1:0] cfg_pack_en;
  wire [31:0] cfg_flush_ns;
  wire [NUM_ETH*4-1:0] cfg_port_speed;
  wire [NUM_ETH-1:0] cfg_tpl_udp;
  wire [NUM_ETH-1:0] cfg_tpl_vlan_en;
  wire [NUM_ETH*ETH_CLASS_W-1:0] cfg_tpl_class;
  wire [NUM_ETH*48-1:0] cfg_tpl_dmac;
  wire [NUM_ETH*48-1:0] cfg_tpl_smac;
  wire [NUM_ETH*VID_W-1:0] cfg_tpl_vid;
  wire [NUM_ETH*PCP_W-1:0] cfg_tpl_pcp;
  wire [NUM_ETH*32-1:0] cfg_tpl_ip_src;
  wire [NUM_ETH*32-1:0] cfg_tpl_ip_dst;
  wire [NUM_ETH*16-1:0] cfg_tpl_udp_src;
  wire [NUM_ETH*8-1:0] cfg_tpl_ttl;
  wire [NUM_ETH*8-1:0] cfg_tpl_tos;
  wire [DELAY_CLASSES*32-1:0] cfg_delay_ns;
  wire [NUM_PROF*RATE_MODE_W-1:0] cfg_rate_mode;
  wire [NUM_PROF*RATE_COST_W-1:0] cfg_rate_cost;
  wire [NUM_PROF*RATE_BURST_W-1:0] cfg_rate_burst;
  wire [NUM_PROF*MAC_LEN_W-1:0] cfg_sec_mac_len;
  wire [NUM_PROF*FRESH_LEN_W-1:0] cfg_sec_fresh_len;
  wire [NUM_PROF*FRESH_BITS_W-1:0] cfg_sec_fresh_bits;
  wire [NUM_PROF*WINDOW_W-1:0] cfg_sec_window;

  // ingress to buffer
  wire [EPOCH_W-1:0] epoch;
  wire buf_free_valid;
  wire [CELL_IDX_W-1:0] buf_free_cell;
  wire [CELL_IDX_W:0] buf_free_count;
  wire ing_free_pop;
  wire ing_cell_wr_valid;
  wire ing_cell_wr_ready;
  wire [CELL_IDX_W-1:0] ing_cell_wr_cell;
  wire [CELL_W-1:0] ing_cell_wr_data;
  wire [CELL_IDX_W-1:0] ing_cell_wr_next;
  wire ing_desc_wr_valid;
  wire [CELL_IDX_W-1:0] ing_desc_wr_handle;
  wire [DESC_W-1:0] ing_desc_wr_data;
  wire ing_abort_valid;
  wire ing_abort_ready;
  wire [CELL_IDX_W-1:0] ing_abort_handle;
  wire [NCELL_W-1:0] ing_abort_ncell;

  // ingress to order and state
  wire [NUM_CHAN-1:0] ing_key_valid;
  wire [NUM_CHAN*KEY_W-1:0] ing_key;
  wire [NUM_CHAN*STAMP_W-1:0] ing_key_stamp;
  wire [NUM_CHAN*FRAC_W-1:0] ing_key_frac;
  wire [NUM_CHAN-1:0] ing_pdu_valid;
  wire [NUM_CHAN-1:0] ing_pdu_handle_valid;
  wire [NUM_CHAN*CELL_IDX_W-1:0] ing_pdu_handle;
  wire [NUM_CHAN*LEN_W-1:0] ing_pdu_len;
  wire [NUM_CHAN*REASON_W-1:0] ing_pdu_reason;
  wire [NUM_CHAN-1:0] ing_end_valid;
  wire [NUM_CHAN*REASON_W-1:0] ing_end_reason;
  wire [NUM_CHAN*STAMP_W-1:0] ing_end_stamp;
  wire [NUM_CHAN-1:0] sta_room;
  wire ing_drop_valid;
  wire [REASON_W-1:0] ing_drop_reason;
  wire [PORT_W-1:0] ing_drop_source;

  // lookup
  wire sta_lk_valid;
  wire lkp_lk_ready;
  wire [KEY_W-1:0] sta_lk_key;
  wire [TAG_W-1:0] sta_lk_tag;
  wire lkp_rsp_valid;
  wire [TAG_W-1:0] lkp_rsp_tag;
  wire [HIT_W-1:0] lkp_rsp_hit;
  wire [ACT_W-1:0] lkp_rsp_action;
  wire csr_tbl_valid;
  wire lkp_tbl_ready;
  wire [TBL_OP_W-1:0] csr_tbl_op;
  wire [TBL_TGT_W-1:0] csr_tbl_target;
  wire [TBL_IDX_W-1:0] csr_tbl_index;
  wire [KEY_W-1:0] csr_tbl_key;
  wire [KEY_W-1:0] csr_tbl_mask;
  wire [ACT_W-1:0] csr_tbl_action;
  wire lkp_tbl_done;
  wire lkp_tbl_rd_valid;
  wire [KEY_W-1:0] lkp_tbl_rd_key;
  wire [KEY_W-1:0] lkp_tbl_rd_mask;
  wire [ACT_W-1:0] lkp_tbl_rd_action;

  // state commands
  wire csr_st_valid;
  wire sta_st_ready;
  wire [ST_OP_W-1:0] csr_st_op;
  wire [STATE_IDX_W-1:0] csr_st_index;
  wire [FRESH_W-1:0] csr_st_fresh;
  wire [RATE_TIME_W-1:0] csr_st_rate_time;
  wire sta_st_done;
  wire [FRESH_W-1:0] sta_st_rd_fresh;
  wire [RATE_TIME_W-1:0] sta_st_rd_rate_time;
  wire [GEN_W-1:0] sta_st_rd_gen;

  // commit outcomes
  wire sta_ref_valid;
  wire [CELL_IDX_W-1:0] sta_ref_handle;
  wire [PORT_W-1:0] sta_ref_count;
  wire sta_out_valid;
  wire [NUM_PORT-1:0] sta_out_dest;
  wire [ENQ_W-1:0] sta_out_entry;
  wire sta_out_delayed;
  wire [DELAY_CLASS_W-1:0] sta_out_delay_class;
  wire [STAMP_W-1:0] sta_out_stamp;
  wire sta_ev_valid;
  wire sta_ev_accept;
  wire [REASON_W-1:0] sta_ev_reason;
  wire [PORT_W-1:0] sta_ev_source;
  wire [STATE_IDX_W-1:0] sta_ev_state_idx;

  // route counters
  wire sta_cnt_swap;
  wire sta_cnt_rd_done;
  wire [ROUTE_COUNT_W-1:0] sta_cnt_rd_accept;
  wire [ROUTE_COUNT_W-1:0] sta_cnt_rd_drop;
  wire csr_cnt_snap;
  wire csr_cnt_rd_valid;
  wire [STATE_IDX_W-1:0] csr_cnt_rd_index;

  // port handshakes for the frame counters
  wire [NUM_ETH-1:0] cnt_eth_rx_beat;
  wire [NUM_ETH-1:0] cnt_eth_tx_beat;
  wire [NUM_CAN-1:0] cnt_can_rx_beat;
  wire [NUM_CAN-1:0] cnt_can_tx_beat;

  // message authentication
  wire sta_mac_req_valid;
  wire [CHAN_W-1:0] sta_mac_req_chan;
  wire [TAG_W-1:0] sta_mac_req_tag;
  wire sta_mac_req_replay;
  wire [CELL_IDX_W-1:0] sta_mac_req_handle;
  wire [LEN_W-1:0] sta_mac_req_len;
  wire [MAC_LEN_W-1:0] sta_mac_req_mac_len;
  wire [FRESH_LEN_W-1:0] sta_mac_req_fresh_len;
  wire [FRESH_BITS_W-1:0] sta_mac_req_fresh_bits;
  wire [WINDOW_W-1:0] sta_mac_req_window;
  wire [KEY_IDX_W-1:0] sta_mac_req_key_idx;
  wire [DATA_ID_W-1:0] sta_mac_req_data_id;
  wire [FRESH_W-1:0] sta_mac_req_ref;
  wire sta_mac_req_chain;
  wire [ROQ_IDX_W-1:0] sta_mac_req_prev;
  wire [NUM_CHAN-1:0] mac_req_room;
  wire mac_res_valid;
  wire [CHAN_W-1:0] mac_res_chan;
  wire [TAG_W-1:0] mac_res_tag;
  wire mac_res_replay;
  wire mac_res_pass;
  wire [REASON_W-1:0] mac_res_reason;
  wire [FRESH_W-1:0] mac_res_fresh;
  wire [FRESH_W-1:0] mac_res_ref;
  wire mac_cand_valid;
  wire [CHAN_W-1:0] mac_cand_chan;
  wire [TAG_W-1:0] mac_cand_tag;
  wire [FRESH_W-1:0] mac_cand_fresh;
  wire mac_cand_use;
  wire [FRESH_W-1:0] mac_cand_next;
  wire csr_key_valid;
  wire mac_key_ready;
  wire [KEY_IDX_W-1:0] csr_key_index;
  wire [KEY_VALUE_W-1:0] csr_key_value;
  wire mac_key_done;

  // release to egress
  wire [NUM_PORT-1:0] rel_enq_valid;
  wire [NUM_PORT*ENQ_W-1:0] rel_enq_entry;

  // cell reads of the egress and the MAC unit, shared buffer read port
  wire egr_rd_req_valid;
  wire egr_rd_req_ready;
  wire [CELL_IDX_W-1:0] egr_rd_req_cell;
  wire [RD_TAG_W-1:0] egr_rd_req_tag;
  wire buf_rd_rsp_valid;
  wire [RD_TAG_W-1:0] buf_rd_rsp_tag;
  wire [CELL_W-1:0] buf_rd_rsp_data;
  wire [CELL_IDX_W-1:0] buf_rd_rsp_next;
  wire mac_rd_req_valid;
  wire mac_rd_req_ready;
  wire [CELL_IDX_W-1:0] mac_rd_req_cell;
  wire [RD_TAG_W-1:0] mac_rd_req_tag;
  wire buf_mac_rsp_valid;
  wire [RD_TAG_W-1:0] buf_mac_rsp_tag;
  wire [CELL_W-1:0] buf_mac_rsp_data;
  wire [CELL_IDX_W-1:0] buf_mac_rsp_next;
  wire mux_rd_req_valid;
  wire buf_rd_req_ready;
  wire [CELL_IDX_W-1:0] mux_rd_req_cell;
  wire [RD_TAG_W-1:0] mux_rd_req_tag;
  wire buf_cell_rsp_valid;
  wire [RD_TAG_W-1:0] buf_cell_rsp_tag;
  wire [CELL_W-1:0] buf_cell_rsp_data;
  wire [CELL_IDX_W-1:0] buf_cell_rsp_next;

  // egress to buffer
  wire egr_desc_rd_valid;
  wire egr_desc_rd_ready;
  wire [CELL_IDX_W-1:0] egr_desc_rd_handle;
  wire [RD_TAG_W-1:0] egr_desc_rd_tag;
  wire buf_desc_rsp_valid;
  wire [RD_TAG_W-1:0] buf_desc_rsp_tag;
  wire [DESC_W-1:0] buf_desc_rsp_data;
  wire egr_ref_dec_valid;
  wire egr_ref_dec_ready;
  wire [CELL_IDX_W-1:0] egr_ref_dec_handle;
  wire [PORT_W-1:0] egr_ref_dec_count;
  wire [NUM_PORT-1:0] egr_drop_valid;
  wire [NUM_PORT-1:0] egr_sent_valid;

  // The register unit has no route counter registers yet, so no snapshot or
  // route read is requested and the answers are not used.
  assign cnt_eth_rx_beat = eth_rx_tvalid & eth_rx_tready;
  assign cnt_eth_tx_beat = eth_tx_tvalid & eth_tx_tready;
  assign cnt_can_rx_beat = can_rx_valid & can_rx_ready;
  assign cnt_can_tx_beat = can_tx_valid & can_tx_ready;

  // per-port stream gathering
  assign eth_rx_tdata = {eth3_rx_tdata, eth2_rx_tdata, eth1_rx_tdata, eth0_rx_tdata};
  assign eth_rx_tkeep = {eth3_rx_tkeep, eth2_rx_tkeep, eth1_rx_tkeep, eth0_rx_tkeep};
  assign eth_rx_tvalid = {eth3_rx_tvalid, eth2_rx_tvalid, eth1_rx_tvalid, eth0_rx_tvalid};
  assign eth_rx_tlast = {eth3_rx_tlast, eth2_rx_tlast, eth1_rx_tlast, eth0_rx_tlast};
  assign eth_rx_tuser = {eth3_rx_tuser, eth2_rx_tuser, eth1_rx_tuser, eth0_rx_tuser};
  assign eth0_rx_tready = eth_rx_tready[0];
  assign eth1_rx_tready = eth_rx_tready[1];
  assign eth2_rx_tready = eth_rx_tready[2];
  assign eth3_rx_tready = eth_rx_tready[3];

  assign eth_tx_tready = {eth3_tx_tready, eth2_tx_tready, eth1_tx_tready, eth0_tx_tready};
  assign eth0_tx_tdata = eth_tx_tdata[0*BEAT_W+:BEAT_W];
  assign eth1_tx_tdata = eth_tx_tdata[1*BEAT_W+:BEAT_W];
  assign eth2_tx_tdata = eth_tx_tdata[2*BEAT_W+:BEAT_W];
  assign eth3_tx_tdata = eth_tx_tdata[3*BEAT_W+:BEAT_W];
  assign eth0_tx_tkeep = eth_tx_tkeep[0*KEEP_W+:KEEP_W];
  assign eth1_tx_tkeep = eth_tx_tkeep[1*KEEP_W+:KEEP_W];
  assign eth2_tx_tkeep = eth_tx_tkeep[2*KEEP_W+:KEEP_W];
  assign eth3_tx_tkeep = eth_tx_tkeep[3*KEEP_W+:KEEP_W];
  assign eth0_tx_tvalid = eth_tx_tvalid[0];
  assign eth1_tx_tvalid = eth_tx_tvalid[1];
  assign eth2_tx_tvalid = eth_tx_tvalid[2];
  assign eth3_tx_tvalid = eth_tx_tvalid[3];
  assign eth0_tx_tlast = eth_tx_tlast[0];
  assign eth1_tx_tlast = eth_tx_tlast[1];
  assign eth2_tx_tlast = eth_tx_tlast[2];
  assign eth3_tx_tlast = eth_tx_tlast[3];
  assign eth0_tx_tuser = eth_tx_tuser[0];
  assign eth1_tx_tuser = eth_tx_tuser[1];
  assign eth2_tx_tuser = eth_tx_tuser[2];
  assign eth3_tx_tuser = eth_tx_tuser[3];

  cvy_ing u_ing (
      .clk(clk),
      .rst_n(rst_sync_n),
      .init_done(init_done),
      .eth_rx_tdata(eth_rx_tdata),
      .eth_rx_tkeep(eth_rx_tkeep),
      .eth_rx_tvalid(eth_rx_tvalid),
      .eth_rx_tready(eth_rx_tready),
      .eth_rx_tlast(eth_rx_tlast),
      .eth_rx_tuser(eth_rx_tuser),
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
      .time_frac(time_frac),
      .time_step(time_step),
      .epoch(epoch),
      .cfg_tun_etype(cfg_tun_etype),
      .cfg_tun_udp_port(cfg_tun_udp_port),
      .cfg_tun_etype_en(cfg_tun_etype_en),
      .cfg_tun_udp_en(cfg_tun_udp_en),
      .buf_free_valid(buf_free_valid),
      .buf_free_cell(buf_free_cell),
      .ing_free_pop(ing_free_pop),
      .ing_cell_wr_valid(ing_cell_wr_valid),
      .ing_cell_wr_ready(ing_cell_wr_ready),
      .ing_cell_wr_cell(ing_cell_wr_cell),
      .ing_cell_wr_data(ing_cell_wr_data),
      .ing_cell_wr_next(ing_cell_wr_next),
      .ing_desc_wr_valid(ing_desc_wr_valid),
      .ing_desc_wr_handle(ing_desc_wr_handle),
      .ing_desc_wr_data(ing_desc_wr_data),
      .ing_abort_valid(ing_abort_valid),
      .ing_abort_ready(ing_abort_ready),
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
      .sta_room(sta_room),
      .ing_drop_valid(ing_drop_valid),
      .ing_drop_reason(ing_drop_reason),
      .ing_drop_source(ing_drop_source)
  );

  cvy_buf u_buf (
      .clk(clk),
      .rst_n(rst_sync_n),
      .buf_init_done(buf_init_done),
      .buf_free_valid(buf_free_valid),
      .buf_free_cell(buf_free_cell),
      .buf_free_count(buf_free_count),
      .ing_free_pop(ing_free_pop),
      .ing_cell_wr_valid(ing_cell_wr_valid),
      .ing_cell_wr_ready(ing_cell_wr_ready),
      .ing_cell_wr_cell(ing_cell_wr_cell),
      .ing_cell_wr_data(ing_cell_wr_data),
      .ing_cell_wr_next(ing_cell_wr_next),
      .ing_desc_wr_valid(ing_desc_wr_valid),
      .ing_desc_wr_handle(ing_desc_wr_handle),
      .ing_desc_wr_data(ing_desc_wr_data),
      .ing_abort_valid(ing_abort_valid),
      .ing_abort_ready(ing_abort_ready),
      .ing_abort_handle(ing_abort_handle),
      .ing_abort_ncell(ing_abort_ncell),
      .sta_ref_valid(sta_ref_valid),
      .sta_ref_handle(sta_ref_handle),
      .sta_ref_count(sta_ref_count),
      .egr_ref_dec_valid(egr_ref_dec_valid),
      .egr_ref_dec_ready(egr_ref_dec_ready),
      .egr_ref_dec_handle(egr_ref_dec_handle),
      .egr_ref_dec_count(egr_ref_dec_count),
      .egr_rd_req_valid(mux_rd_req_valid),
      .egr_rd_req_ready(buf_rd_req_ready),
      .egr_rd_req_cell(mux_rd_req_cell),
      .egr_rd_req_tag(mux_rd_req_tag),
      .buf_rd_rsp_valid(buf_cell_rsp_valid),
      .buf_rd_rsp_tag(buf_cell_rsp_tag),
      .buf_rd_rsp_data(buf_cell_rsp_data),
      .buf_rd_rsp_next(buf_cell_rsp_next),
      .egr_desc_rd_valid(egr_desc_rd_valid),
      .egr_desc_rd_ready(egr_desc_rd_ready),
      .egr_desc_rd_handle(egr_desc_rd_handle),
      .egr_desc_rd_tag(egr_desc_rd_tag),
      .buf_desc_rsp_valid(buf_desc_rsp_valid),
      .buf_desc_rsp_tag(buf_desc_rsp_tag),
      .buf_desc_rsp_data(buf_desc_rsp_data)
  );

  cvy_buf_rdmux u_rdmux (
      .clk(clk),
      .rst_n(rst_sync_n),
      .egr_rd_req_valid(egr_rd_req_valid),
      .egr_rd_req_ready(egr_rd_req_ready),
      .egr_rd_req_cell(egr_rd_req_cell),
      .egr_rd_req_tag(egr_rd_req_tag),
      .buf_rd_rsp_valid(buf_rd_rsp_valid),
      .buf_rd_rsp_tag(buf_rd_rsp_tag),
      .buf_rd_rsp_data(buf_rd_rsp_data),
      .buf_rd_rsp_next(buf_rd_rsp_next),
      .mac_rd_req_valid(mac_rd_req_valid),
      .mac_rd_req_ready(mac_rd_req_ready),
      .mac_rd_req_cell(mac_rd_req_cell),
      .mac_rd_req_tag(mac_rd_req_tag),
      .buf_mac_rsp_valid(buf_mac_rsp_valid),
      .buf_mac_rsp_tag(buf_mac_rsp_tag),
      .buf_mac_rsp_data(buf_mac_rsp_data),
      .buf_mac_rsp_next(buf_mac_rsp_next),
      .mux_rd_req_valid(mux_rd_req_valid),
      .buf_rd_req_ready(buf_rd_req_ready),
      .mux_rd_req_cell(mux_rd_req_cell),
      .mux_rd_req_tag(mux_rd_req_tag),
      .buf_cell_rsp_valid(buf_cell_rsp_valid),
      .buf_cell_rsp_tag(buf_cell_rsp_tag),
      .buf_cell_rsp_data(buf_cell_rsp_data),
      .buf_cell_rsp_next(buf_cell_rsp_next)
  );

  cvy_lkp u_lkp (
      .clk(clk),
      .rst_n(rst_sync_n),
      .lkp_init_done(lkp_init_done),
      .sta_lk_valid(sta_lk_valid),
      .lkp_lk_ready(lkp_lk_ready),
      .sta_lk_key(sta_lk_key),
      .sta_lk_tag(sta_lk_tag),
      .lkp_rsp_valid(lkp_rsp_valid),
      .lkp_rsp_tag(lkp_rsp_tag),
      .lkp_rsp_hit(lkp_rsp_hit),
      .lkp_rsp_action(lkp_rsp_action),
      .csr_tbl_valid(csr_tbl_valid),
      .lkp_tbl_ready(lkp_tbl_ready),
      .csr_tbl_op(csr_tbl_op),
      .csr_tbl_target(csr_tbl_target),
      .csr_tbl_index(csr_tbl_index),
      .csr_tbl_key(csr_tbl_key),
      .csr_tbl_mask(csr_tbl_mask),
      .csr_tbl_action(csr_tbl_action),
      .lkp_tbl_done(lkp_tbl_done),
      .lkp_tbl_rd_valid(lkp_tbl_rd_valid),
      .lkp_tbl_rd_key(lkp_tbl_rd_key),
      .lkp_tbl_rd_mask(lkp_tbl_rd_mask),
      .lkp_tbl_rd_action(lkp_tbl_rd_action)
  );

  cvy_sta u_sta (
      .clk(clk),
      .rst_n(rst_sync_n),
      .sta_init_done(sta_init_done),
      .cfg_rate_mode(cfg_rate_mode),
      .cfg_rate_cost(cfg_rate_cost),
      .cfg_rate_burst(cfg_rate_burst),
      .cfg_sec_mac_len(cfg_sec_mac_len),
      .cfg_sec_fresh_len(cfg_sec_fresh_len),
      .cfg_sec_fresh_bits(cfg_sec_fresh_bits),
      .cfg_sec_window(cfg_sec_window),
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
      .sta_room(sta_room),
      .sta_lk_valid(sta_lk_valid),
      .lkp_lk_ready(lkp_lk_ready),
      .sta_lk_key(sta_lk_key),
      .sta_lk_tag(sta_lk_tag),
      .lkp_rsp_valid(lkp_rsp_valid),
      .lkp_rsp_tag(lkp_rsp_tag),
      .lkp_rsp_hit(lkp_rsp_hit),
      .lkp_rsp_action(lkp_rsp_action),
      .csr_st_valid(csr_st_valid),
      .sta_st_ready(sta_st_ready),
      .csr_st_op(csr_st_op),
      .csr_st_index(csr_st_index),
      .csr_st_fresh(csr_st_fresh),
      .csr_st_rate_time(csr_st_rate_time),
      .sta_st_done(sta_st_done),
      .sta_st_rd_fresh(sta_st_rd_fresh),
      .sta_st_rd_rate_time(sta_st_rd_rate_time),
      .sta_st_rd_gen(sta_st_rd_gen),
      .sta_ref_valid(sta_ref_valid),
      .sta_ref_handle(sta_ref_handle),
      .sta_ref_count(sta_ref_count),
      .sta_out_valid(sta_out_valid),
      .sta_out_dest(sta_out_dest),
      .sta_out_entry(sta_out_entry),
      .sta_out_delayed(sta_out_delayed),
      .sta_out_delay_class(sta_out_delay_class),
      .sta_out_stamp(sta_out_stamp),
      .sta_ev_valid(sta_ev_valid),
      .sta_ev_accept(sta_ev_accept),
      .sta_ev_reason(sta_ev_reason),
      .sta_ev_source(sta_ev_source),
      .sta_ev_state_idx(sta_ev_state_idx),
      .csr_cnt_snap(csr_cnt_snap),
      .csr_cnt_rd_valid(csr_cnt_rd_valid),
      .csr_cnt_rd_index(csr_cnt_rd_index),
      .sta_cnt_swap(sta_cnt_swap),
      .sta_cnt_rd_done(sta_cnt_rd_done),
      .sta_cnt_rd_accept(sta_cnt_rd_accept),
      .sta_cnt_rd_drop(sta_cnt_rd_drop),
      .sta_mac_req_valid(sta_mac_req_valid),
      .sta_mac_req_chan(sta_mac_req_chan),
      .sta_mac_req_tag(sta_mac_req_tag),
      .sta_mac_req_replay(sta_mac_req_replay),
      .sta_mac_req_handle(sta_mac_req_handle),
      .sta_mac_req_len(sta_mac_req_len),
      .sta_mac_req_mac_len(sta_mac_req_mac_len),
      .sta_mac_req_fresh_len(sta_mac_req_fresh_len),
      .sta_mac_req_fresh_bits(sta_mac_req_fresh_bits),
      .sta_mac_req_window(sta_mac_req_window),
      .sta_mac_req_key_idx(sta_mac_req_key_idx),
      .sta_mac_req_data_id(sta_mac_req_data_id),
      .sta_mac_req_ref(sta_mac_req_ref),
      .sta_mac_req_chain(sta_mac_req_chain),
      .sta_mac_req_prev(sta_mac_req_prev),
      .mac_req_room(mac_req_room),
      .mac_res_valid(mac_res_valid),
      .mac_res_chan(mac_res_chan),
      .mac_res_tag(mac_res_tag),
      .mac_res_replay(mac_res_replay),
      .mac_res_pass(mac_res_pass),
      .mac_res_reason(mac_res_reason),
      .mac_res_fresh(mac_res_fresh),
      .mac_res_ref(mac_res_ref),
      .mac_cand_valid(mac_cand_valid),
      .mac_cand_chan(mac_cand_chan),
      .mac_cand_tag(mac_cand_tag),
      .mac_cand_fresh(mac_cand_fresh),
      .mac_cand_use(mac_cand_use),
      .mac_cand_next(mac_cand_next)
  );

  cvy_mac u_mac (
      .clk(clk),
      .rst_n(rst_sync_n),
      .sta_mac_req_valid(sta_mac_req_valid),
      .sta_mac_req_chan(sta_mac_req_chan),
      .sta_mac_req_tag(sta_mac_req_tag),
      .sta_mac_req_replay(sta_mac_req_replay),
      .sta_mac_req_handle(sta_mac_req_handle),
      .sta_mac_req_len(sta_mac_req_len),
      .sta_mac_req_mac_len(sta_mac_req_mac_len),
      .sta_mac_req_fresh_len(sta_mac_req_fresh_len),
      .sta_mac_req_fresh_bits(sta_mac_req_fresh_bits),
      .sta_mac_req_window(sta_mac_req_window),
      .sta_mac_req_key_idx(sta_mac_req_key_idx),
      .sta_mac_req_data_id(sta_mac_req_data_id),
      .sta_mac_req_ref(sta_mac_req_ref),
      .sta_mac_req_chain(sta_mac_req_chain),
      .sta_mac_req_prev(sta_mac_req_prev),
      .mac_req_room(mac_req_room),
      .mac_res_valid(mac_res_valid),
      .mac_res_chan(mac_res_chan),
      .mac_res_tag(mac_res_tag),
      .mac_res_replay(mac_res_replay),
      .mac_res_pass(mac_res_pass),
      .mac_res_reason(mac_res_reason),
      .mac_res_fresh(mac_res_fresh),
      .mac_res_ref(mac_res_ref),
      .mac_cand_valid(mac_cand_valid),
      .mac_cand_chan(mac_cand_chan),
      .mac_cand_tag(mac_cand_tag),
      .mac_cand_fresh(mac_cand_fresh),
      .mac_cand_use(mac_cand_use),
      .mac_cand_next(mac_cand_next),
      .mac_rd_req_valid(mac_rd_req_valid),
      .mac_rd_req_ready(mac_rd_req_ready),
      .mac_rd_req_cell(mac_rd_req_cell),
      .mac_rd_req_tag(mac_rd_req_tag),
      .buf_mac_rsp_valid(buf_mac_rsp_valid),
      .buf_mac_rsp_tag(buf_mac_rsp_tag),
      .buf_mac_rsp_data(buf_mac_rsp_data),
      .buf_mac_rsp_next(buf_mac_rsp_next),
      .csr_key_valid(csr_key_valid),
      .csr_key_index(csr_key_index),
      .csr_key_value(csr_key_value),
      .mac_key_ready(mac_key_ready),
      .mac_key_done(mac_key_done)
  );

  cvy_rel u_rel (
      .clk(clk),
      .rst_n(rst_sync_n),
      .rel_init_done(rel_init_done),
      .time_ns(time_ns),
      .epoch(epoch),
      .cfg_delay_ns(cfg_delay_ns),
      .sta_out_valid(sta_out_valid),
      .sta_out_dest(sta_out_dest),
      .sta_out_entry(sta_out_entry),
      .sta_out_delayed(sta_out_delayed),
      .sta_out_delay_class(sta_out_delay_class),
      .sta_out_stamp(sta_out_stamp),
      .rel_enq_valid(rel_enq_valid),
      .rel_enq_entry(rel_enq_entry)
  );

  cvy_egr u_egr (
      .clk(clk),
      .rst_n(rst_sync_n),
      .egr_init_done(egr_init_done),
      .time_ns(time_ns),
      .time_step(time_step),
      .cfg_pack_en(cfg_pack_en),
      .cfg_flush_ns(cfg_flush_ns),
      .cfg_port_speed(cfg_port_speed),
      .cfg_tun_etype(cfg_tun_etype),
      .cfg_tun_udp_port(cfg_tun_udp_port),
      .cfg_tpl_udp(cfg_tpl_udp),
      .cfg_tpl_vlan_en(cfg_tpl_vlan_en),
      .cfg_tpl_class(cfg_tpl_class),
      .cfg_tpl_dmac(cfg_tpl_dmac),
      .cfg_tpl_smac(cfg_tpl_smac),
      .cfg_tpl_vid(cfg_tpl_vid),
      .cfg_tpl_pcp(cfg_tpl_pcp),
      .cfg_tpl_ip_src(cfg_tpl_ip_src),
      .cfg_tpl_ip_dst(cfg_tpl_ip_dst),
      .cfg_tpl_udp_src(cfg_tpl_udp_src),
      .cfg_tpl_ttl(cfg_tpl_ttl),
      .cfg_tpl_tos(cfg_tpl_tos),
      .rel_enq_valid(rel_enq_valid),
      .rel_enq_entry(rel_enq_entry),
      .egr_rd_req_valid(egr_rd_req_valid),
      .egr_rd_req_ready(egr_rd_req_ready),
      .egr_rd_req_cell(egr_rd_req_cell),
      .egr_rd_req_tag(egr_rd_req_tag),
      .buf_rd_rsp_valid(buf_rd_rsp_valid),
      .buf_rd_rsp_tag(buf_rd_rsp_tag),
      .buf_rd_rsp_data(buf_rd_rsp_data),
      .buf_rd_rsp_next(buf_rd_rsp_next),
      .egr_desc_rd_valid(egr_desc_rd_valid),
      .egr_desc_rd_ready(egr_desc_rd_ready),
      .egr_desc_rd_handle(egr_desc_rd_handle),
      .egr_desc_rd_tag(egr_desc_rd_tag),
      .buf_desc_rsp_valid(buf_desc_rsp_valid),
      .buf_desc_rsp_tag(buf_desc_rsp_tag),
      .buf_desc_rsp_data(buf_desc_rsp_data),
      .egr_ref_dec_valid(egr_ref_dec_valid),
      .egr_ref_dec_ready(egr_ref_dec_ready),
      .egr_ref_dec_handle(egr_ref_dec_handle),
      .egr_ref_dec_count(egr_ref_dec_count),
      .egr_drop_valid(egr_drop_valid),
      .egr_sent_valid(egr_sent_valid),
      .eth_tx_tdata(eth_tx_tdata),
      .eth_tx_tkeep(eth_tx_tkeep),
      .eth_tx_tvalid(eth_tx_tvalid),
      .eth_tx_tready(eth_tx_tready),
      .eth_tx_tlast(eth_tx_tlast),
      .eth_tx_tuser(eth_tx_tuser),
      .can_tx_valid(can_tx_valid),
      .can_tx_ready(can_tx_ready),
      .can_tx_data(can_tx_data),
      .can_tx_last(can_tx_last),
      .can_tx_error(can_tx_error),
      .can_tx_id(can_tx_id),
      .can_tx_ide(can_tx_ide),
      .can_tx_fdf(can_tx_fdf),
      .can_tx_brs(can_tx_brs),
      .can_tx_esi(can_tx_esi),
      .can_tx_dlc(can_tx_dlc)
  );

  cvy_csr u_csr (
      .clk(clk),
      .rst_n(rst_n),
      .rst_sync_n(rst_sync_n),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_pready(apb_pready),
      .apb_prdata(apb_prdata),
      .apb_pslverr(apb_pslverr),
      .irq(irq),
      .time_ns(time_ns),
      .time_step(time_step),
      .buf_init_done(buf_init_done),
      .buf_free_count(buf_free_count),
      .lkp_init_done(lkp_init_done),
      .sta_init_done(sta_init_done),
      .rel_init_done(rel_init_done),
      .egr_init_done(egr_init_done),
      .init_done(init_done),
      .cfg_tun_etype(cfg_tun_etype),
      .cfg_tun_udp_port(cfg_tun_udp_port),
      .cfg_tun_etype_en(cfg_tun_etype_en),
      .cfg_tun_udp_en(cfg_tun_udp_en),
      .cfg_pack_en(cfg_pack_en),
      .cfg_flush_ns(cfg_flush_ns),
      .cfg_port_speed(cfg_port_speed),
      .cfg_tpl_udp(cfg_tpl_udp),
      .cfg_tpl_vlan_en(cfg_tpl_vlan_en),
      .cfg_tpl_class(cfg_tpl_class),
      .cfg_tpl_dmac(cfg_tpl_dmac),
      .cfg_tpl_smac(cfg_tpl_smac),
      .cfg_tpl_vid(cfg_tpl_vid),
      .cfg_tpl_pcp(cfg_tpl_pcp),
      .cfg_tpl_ip_src(cfg_tpl_ip_src),
      .cfg_tpl_ip_dst(cfg_tpl_ip_dst),
      .cfg_tpl_udp_src(cfg_tpl_udp_src),
      .cfg_tpl_ttl(cfg_tpl_ttl),
      .cfg_tpl_tos(cfg_tpl_tos),
      .cfg_delay_ns(cfg_delay_ns),
      .cfg_rate_mode(cfg_rate_mode),
      .cfg_rate_cost(cfg_rate_cost),
      .cfg_rate_burst(cfg_rate_burst),
      .cfg_sec_mac_len(cfg_sec_mac_len),
      .cfg_sec_fresh_len(cfg_sec_fresh_len),
      .cfg_sec_fresh_bits(cfg_sec_fresh_bits),
      .cfg_sec_window(cfg_sec_window),
      .csr_tbl_valid(csr_tbl_valid),
      .lkp_tbl_ready(lkp_tbl_ready),
      .csr_tbl_op(csr_tbl_op),
      .csr_tbl_target(csr_tbl_target),
      .csr_tbl_index(csr_tbl_index),
      .csr_tbl_key(csr_tbl_key),
      .csr_tbl_mask(csr_tbl_mask),
      .csr_tbl_action(csr_tbl_action),
      .lkp_tbl_done(lkp_tbl_done),
      .lkp_tbl_rd_valid(lkp_tbl_rd_valid),
      .lkp_tbl_rd_key(lkp_tbl_rd_key),
      .lkp_tbl_rd_mask(lkp_tbl_rd_mask),
      .lkp_tbl_rd_action(lkp_tbl_rd_action),
      .csr_st_valid(csr_st_valid),
      .sta_st_ready(sta_st_ready),
      .csr_st_op(csr_st_op),
      .csr_st_index(csr_st_index),
      .csr_st_fresh(csr_st_fresh),
      .csr_st_rate_time(csr_st_rate_time),
      .sta_st_done(sta_st_done),
      .sta_st_rd_fresh(sta_st_rd_fresh),
      .sta_st_rd_rate_time(sta_st_rd_rate_time),
      .sta_st_rd_gen(sta_st_rd_gen),
      .csr_key_valid(csr_key_valid),
      .mac_key_ready(mac_key_ready),
      .csr_key_index(csr_key_index),
      .csr_key_value(csr_key_value),
      .mac_key_done(mac_key_done),
      .sta_ev_valid(sta_ev_valid),
      .sta_ev_accept(sta_ev_accept),
      .sta_ev_reason(sta_ev_reason),
      .sta_ev_source(sta_ev_source),
      .sta_ev_state_idx(sta_ev_state_idx),
      .ing_drop_valid(ing_drop_valid),
      .ing_drop_reason(ing_drop_reason),
      .ing_drop_source(ing_drop_source),
      .egr_drop_valid(egr_drop_valid),
      .egr_sent_valid(egr_sent_valid),
      .eth_rx_beat(cnt_eth_rx_beat),
      .eth_rx_last(eth_rx_tlast),
      .eth_rx_keep(eth_rx_tkeep),
      .eth_tx_beat(cnt_eth_tx_beat),
      .eth_tx_last(eth_tx_tlast),
      .eth_tx_user(eth_tx_tuser),
      .eth_tx_keep(eth_tx_tkeep),
      .can_rx_beat(cnt_can_rx_beat),
      .can_rx_last(can_rx_last),
      .can_rx_dlc(can_rx_dlc),
      .can_rx_fdf(can_rx_fdf),
      .can_tx_beat(cnt_can_tx_beat),
      .can_tx_last(can_tx_last),
      .can_tx_error(can_tx_error),
      .can_tx_dlc(can_tx_dlc),
      .can_tx_fdf(can_tx_fdf),
      .csr_cnt_snap(csr_cnt_snap),
      .csr_cnt_rd_valid(csr_cnt_rd_valid),
      .csr_cnt_rd_index(csr_cnt_rd_index),
      .sta_cnt_swap(sta_cnt_swap),
      .sta_cnt_rd_done(sta_cnt_rd_done),
      .sta_cnt_rd_accept(sta_cnt_rd_accept),
      .sta_cnt_rd_drop(sta_cnt_rd_drop)
  );

endmodule
