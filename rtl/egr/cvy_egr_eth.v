module cvy_egr_eth (
    clk,
    rst_n,
    time_ns,
    time_step,
    cfg_pack_en,
    cfg_flush_ns,
    cfg_port_speed,
    cfg_tun_etype,
    cfg_tun_udp_port,
    cfg_tpl_udp,
    cfg_tpl_vlan_en,
    cfg_tpl_class,
    cfg_tpl_dmac,
    cfg_tpl_smac,
    cfg_tpl_vid,
    cfg_tpl_pcp,
    cfg_tpl_ip_src,
    cfg_tpl_ip_dst,
    cfg_tpl_udp_src,
    cfg_tpl_ttl,
    cfg_tpl_tos,
    enq_valid,
    enq_entry,
    rd_req_valid,
    rd_req_ready,
    rd_req_cell,
    rd_rsp_valid,
    rd_rsp_data,
    rd_rsp_next,
    desc_req_valid,
    desc_req_ready,
    desc_req_handle,
    desc_rsp_valid,
    desc_rsp_data,
    ref_dec_valid,
    ref_dec_handle,
    drop_valid,
    sent_valid,
    tx_tdata,
    tx_tkeep,
    tx_tvalid,
    tx_tready,
    tx_tlast,
    tx_tuser
);

  `include "cvy_defs.vh"

  // the per-PDU tunnel header: bus, identifier, flags, length, stamp
  localparam PDU_HDR_BYTES = 11;

  localparam RING_DEPTH = 512;
  localparam TF_DEPTH = 32;
  localparam CELL_DEPTH = 8;
  localparam DESC_DEPTH = 16;
  localparam FRAME_DEPTH = 4;
  localparam HND_DEPTH = 64;
  localparam NDEC_DEPTH = 8;
  localparam COST_DEPTH = 4;
  localparam BEAT_DEPTH = 8;
  localparam DROP_DEPTH = 32;

  localparam RING_W = $clog2(RING_DEPTH);
  localparam PDU_LEN_W = 7;
  localparam COUNT_W = 6;
  localparam RING_DATA_W = CELL_IDX_W + PDU_LEN_W + 1 + CAN_ID_W;
  localparam TF_W = RING_W + COUNT_W + LEN_W + 1;
  localparam TF_CNT_W = $clog2(TF_DEPTH) + 1;
  localparam FRAME_W = 1 + PCP_W + VID_W + VLAN_OP_W + LEN_W;
  localparam PDU_W = CAN_ID_W + 1 + PDU_LEN_W;
  localparam STAMP32_W = 32;
  localparam DESC_FIFO_W = STAMP32_W + 3 + BUS_W;
  localparam HDR_W = 48 * 8;
  localparam HDR_LEN_W = 6;
  localparam PAD_W = 6;
  localparam COST_W = 16;
  localparam BEAT_FIFO_W = BEAT_W + KEEP_W + 2;
  localparam BEAT_CNT_W = $clog2(BEAT_DEPTH) + 1;
  localparam [BEAT_CNT_W-1:0] BEAT_STOP = BEAT_DEPTH - 1;

  input wire clk;
  input wire rst_n;
  input wire [TIME_W-1:0] time_ns;
  input wire time_step;
  input wire cfg_pack_en;
  input wire [31:0] cfg_flush_ns;
  input wire [3:0] cfg_port_speed;
  input wire [15:0] cfg_tun_etype;
  input wire [15:0] cfg_tun_udp_port;
  input wire cfg_tpl_udp;
  input wire cfg_tpl_vlan_en;
  input wire [ETH_CLASS_W-1:0] cfg_tpl_class;
  input wire [47:0] cfg_tpl_dmac;
  input wire [47:0] cfg_tpl_smac;
  input wire [VID_W-1:0] cfg_tpl_vid;
  input wire [PCP_W-1:0] cfg_tpl_pcp;
  input wire [31:0] cfg_tpl_ip_src;
  input wire [31:0] cfg_tpl_ip_dst;
  input wire [15:0] cfg_tpl_udp_src;
  input wire [7:0] cfg_tpl_ttl;
  input wire [7:0] cfg_tpl_tos;
  input wire enq_valid;
  input wire [ENQ_W-1:0] enq_entry;
  output wire rd_req_valid;
  input wire rd_req_ready;
  output wire [CELL_IDX_W-1:0] rd_req_cell;
  input wire rd_rsp_valid;
  input wire [CELL_W-1:0] rd_rsp_data;
  input wire [CELL_IDX_W-1:0] rd_rsp_next;
  output wire desc_req_valid;
  input wire desc_req_ready;
  output wire [CELL_IDX_W-1:0] desc_req_handle;
  input wire desc_rsp_valid;
  input wire [DESC_W-1:0] desc_rsp_data;
  output wire ref_dec_valid;
  output wire [CELL_IDX_W-1:0] ref_dec_handle;
  output wire drop_valid;
  output wire sent_valid;
  output wire [BEAT_W-1:0] tx_tdata;
  output wire [KEEP_W-1:0] tx_tkeep;
  output wire tx_tvalid;
  input wire tx_tready;
  output wire tx_tlast;
  output wire tx_tuser;

  // enqueue port
  reg enq_valid_s1;
  reg [ENQ_W-1:0] enq_entry_s1;

  wire enq_pdu;
  wire eth_enq;
  wire pdu_enq;
  wire [CELL_IDX_W-1:0] enq_handle;
  wire eth_drop;
  wire pdu_drop;
  reg drop_s2;
  reg [CELL_IDX_W-1:0] drop_handle_s2;

  // class queues
  wire tok_valid;
  wire tok_room;
  wire job_valid;
  wire job_ready;
  wire job_tunnel;
  wire [CELL_IDX_W-1:0] job_handle;
  wire [LEN_W-1:0] job_len;
  wire [VLAN_OP_W-1:0] job_vlan_op;
  wire [VID_W-1:0] job_vid;
  wire [PCP_W-1:0] job_pcp;

  // tunnel PDU ring and closed frames
  wire ring_wr_en;
  wire [RING_W-1:0] ring_wr_addr;
  wire [RING_DATA_W-1:0] ring_wr_data;
  wire ring_rd_en;
  wire [RING_W-1:0] ring_rd_addr;
  wire [RING_DATA_W-1:0] ring_rd_data;
  wire [RING_W:0] ring_rd_ptr;
  wire tf_push;
  wire [TF_W-1:0] tf_data;
  wire tf_pop;
  wire tf_valid;
  wire [TF_W-1:0] tf_head;
  wire [TF_CNT_W-1:0] tf_count;

  // fetch to build
  wire cell_valid;
  wire [CELL_W-1:0] cell_data;
  wire cell_pop;
  wire desc_valid;
  wire [DESC_FIFO_W-1:0] desc_data;
  wire desc_pop;
  wire [DESC_FIFO_W-1:0] desc_push_data;
  wire frame_push;
  wire [FRAME_W-1:0] frame_push_data;
  wire frame_full;
  wire frame_valid;
  wire [FRAME_W-1:0] frame_data;
  wire frame_pop;
  wire pdu_push;
  wire [PDU_W-1:0] pdu_push_data;
  wire pdu_full;
  wire pdu_valid;
  wire [PDU_W-1:0] pdu_data;
  wire pdu_pop;
  wire hnd_push;
  wire [CELL_IDX_W-1:0] hnd_push_data;
  wire hnd_full;
  wire hnd_valid;
  wire [CELL_IDX_W-1:0] hnd_data;
  wire hnd_pop;
  wire ndec_push;
  wire [COUNT_W-1:0] ndec_push_data;
  wire ndec_full;
  wire ndec_valid;
  wire [COUNT_W-1:0] ndec_data;
  wire ndec_pop;
  wire walk_valid;
  wire walk_ready;
  wire [CELL_IDX_W-1:0] walk_handle;

  // build
  wire prep_valid;
  wire prep_take;
  wire prep_tunnel;
  wire [LEN_W-1:0] prep_len;
  wire [VLAN_OP_W-1:0] prep_vlan_op;
  wire [VID_W-1:0] prep_vid;
  wire [PCP_W-1:0] prep_pcp;
  wire [COUNT_W-1:0] prep_count;
  wire [HDR_W-1:0] prep_hdr;
  wire [HDR_LEN_W-1:0] prep_hdr_len;
  wire [PAD_W-1:0] prep_pad;
  wire [LEN_W-1:0] prep_sent_len;
  wire cost_push;
  wire [COST_W-1:0] cost_push_data;
  wire cost_valid;
  wire [COST_W-1:0] cost_data;
  // popped as a frame starts at the pacer
  wire cost_pop;
  wire ck_valid;
  wire ck_ready;
  wire [BEAT_W-1:0] ck_data;
  wire [3:0] ck_count;
  wire ck_last;

  // beats out
  wire beat_push;
  wire [BEAT_W-1:0] beat_push_data;
  wire [KEEP_W-1:0] beat_push_keep;
  wire beat_push_last;
  wire beat_push_first;
  wire [BEAT_CNT_W-1:0] beat_count;
  wire [BEAT_CNT_W-1:0] beat_count_next;
  reg beat_stop;
  wire beat_valid;
  wire [BEAT_FIFO_W-1:0] beat_head;
  wire beat_pop;

  // FIFO status nobody needs
  wire unused_tf_fifo_full;
  wire [$clog2(CELL_DEPTH):0] unused_cell_fifo_count;
  wire unused_cell_fifo_full;
  wire [$clog2(DESC_DEPTH):0] unused_desc_fifo_count;
  wire unused_desc_fifo_full;
  wire [$clog2(FRAME_DEPTH):0] unused_frame_fifo_count;
  wire [$clog2(NDEC_DEPTH):0] unused_ndec_fifo_count;
  wire [$clog2(COST_DEPTH):0] unused_cost_fifo_count;
  wire unused_cost_fifo_full;
  wire unused_beat_fifo_full;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq_valid_s1 <= 1'b0;
      enq_entry_s1 <= {ENQ_W{1'b0}};
    end else begin
      enq_valid_s1 <= enq_valid;
      if (enq_valid) begin
        enq_entry_s1 <= enq_entry;
      end
    end
  end

  assign enq_pdu = (enq_entry_s1[ENQ_KIND_BIT] == KIND_PDU);
  assign eth_enq = enq_valid_s1 && !enq_pdu;
  assign pdu_enq = enq_valid_s1 && enq_pdu;
  assign enq_handle = enq_entry_s1[ENQ_HANDLE_LSB+:CELL_IDX_W];

  // transmit drops, a cycle later to relieve the packer's admission path
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_s2 <= 1'b0;
      drop_handle_s2 <= {CELL_IDX_W{1'b0}};
    end else begin
      drop_s2 <= eth_drop || pdu_drop;
      drop_handle_s2 <= enq_handle;
    end
  end

  cvy_egr_eth_queue u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .enq_valid(eth_enq),
      .enq_class(enq_entry_s1[ENQ_CLASS_LSB+:ETH_CLASS_W]),
      .enq_handle(enq_handle),
      .enq_len(enq_entry_s1[ENQ_LEN_LSB+:LEN_W]),
      .enq_vlan_op(enq_entry_s1[ENQ_VLAN_OP_LSB+:VLAN_OP_W]),
      .enq_vid(enq_entry_s1[ENQ_VID_LSB+:VID_W]),
      .enq_pcp(enq_entry_s1[ENQ_PCP_LSB+:PCP_W]),
      .enq_drop(eth_drop),
      .tok_valid(tok_valid),
      .tok_class(cfg_tpl_class),
      .tok_room(tok_room),
      .job_valid(job_valid),
      .job_ready(job_ready),
      .job_tunnel(job_tunnel),
      .job_handle(job_handle),
      .job_len(job_len),
      .job_vlan_op(job_vlan_op),
      .job_vid(job_vid),
      .job_pcp(job_pcp),
      .job_started(cost_pop)
  );

  cvy_egr_pack #(
      .RING_DEPTH(RING_DEPTH),
      .TF_DEPTH(TF_DEPTH),
      .PDU_HDR_BYTES(PDU_HDR_BYTES)
  ) u_pack (
      .clk(clk),
      .rst_n(rst_n),
      .time_ns(time_ns),
      .time_step(time_step),
      .cfg_pack_en(cfg_pack_en),
      .cfg_flush_ns(cfg_flush_ns),
      .cfg_udp(cfg_tpl_udp),
      .pdu_valid(pdu_enq),
      .pdu_handle(enq_handle),
      .pdu_len(enq_entry_s1[ENQ_LEN_LSB+:PDU_LEN_W]),
      .pdu_ide(enq_entry_s1[ENQ_IDE_BIT]),
      .pdu_id(enq_entry_s1[ENQ_ID_LSB+:CAN_ID_W]),
      .pdu_drop(pdu_drop),
      .ring_wr_en(ring_wr_en),
      .ring_wr_addr(ring_wr_addr),
      .ring_wr_data(ring_wr_data),
      .ring_rd_ptr(ring_rd_ptr),
      .tf_count(tf_count),
      .tf_push(tf_push),
      .tf_data(tf_data),
      .tok_valid(tok_valid),
      .tok_room(tok_room)
  );

  cvy_ram_tp #(
      .DEPTH(RING_DEPTH),
      .WIDTH(RING_DATA_W)
  ) u_ring (
      .clk(clk),
      .rd_en(ring_rd_en),
      .rd_addr(ring_rd_addr),
      .rd_data(ring_rd_data),
      .wr_en(ring_wr_en),
      .wr_addr(ring_wr_addr),
      .wr_data(ring_wr_data)
  );

  cvy_egr_eth_fifo #(
      .DEPTH(TF_DEPTH),
      .WIDTH(TF_W)
  ) u_tf_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(tf_push),
      .push_data(tf_data),
      .pop(tf_pop),
      .head_valid(tf_valid),
      .head_data(tf_head),
      .count(tf_count),
      .full(unused_tf_fifo_full)
  );

  cvy_egr_eth_fetch #(
      .RING_DEPTH(RING_DEPTH),
      .CELL_DEPTH(CELL_DEPTH),
      .DESC_DEPTH(DESC_DEPTH)
  ) u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .job_valid(job_valid),
      .job_ready(job_ready),
      .job_tunnel(job_tunnel),
      .job_handle(job_handle),
      .job_len(job_len),
      .job_vlan_op(job_vlan_op),
      .job_vid(job_vid),
      .job_pcp(job_pcp),
      .tf_valid(tf_valid),
      .tf_pop(tf_pop),
      .tf_data(tf_head),
      .ring_rd_en(ring_rd_en),
      .ring_rd_addr(ring_rd_addr),
      .ring_rd_data(ring_rd_data),
      .ring_rd_ptr(ring_rd_ptr),
      .rd_req_valid(rd_req_valid),
      .rd_req_ready(rd_req_ready),
      .rd_req_cell(rd_req_cell),
      .rd_rsp_valid(rd_rsp_valid),
      .rd_rsp_next(rd_rsp_next),
      .desc_req_valid(desc_req_valid),
      .desc_req_ready(desc_req_ready),
      .desc_req_handle(desc_req_handle),
      .cell_pop(cell_pop),
      .desc_pop(desc_pop),
      .frame_push(frame_push),
      .frame_data(frame_push_data),
      .frame_full(frame_full),
      .pdu_push(pdu_push),
      .pdu_data(pdu_push_data),
      .pdu_full(pdu_full),
      .hnd_push(hnd_push),
      .hnd_data(hnd_push_data),
      .hnd_full(hnd_full),
      .ndec_push(ndec_push),
      .ndec_data(ndec_push_data),
      .ndec_full(ndec_full),
      .walk_valid(walk_valid),
      .walk_ready(walk_ready),
      .walk_handle(walk_handle)
  );

  // responses land in FIFOs sized by the fetch credits
  cvy_egr_eth_fifo #(
      .DEPTH(CELL_DEPTH),
      .WIDTH(CELL_W)
  ) u_cell_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(rd_rsp_valid),
      .push_data(rd_rsp_data),
      .pop(cell_pop),
      .head_valid(cell_valid),
      .head_data(cell_data),
      .count(unused_cell_fifo_count),
      .full(unused_cell_fifo_full)
  );

  assign desc_push_data = {
    desc_rsp_data[DESC_STAMP_LSB+:STAMP32_W],
    desc_rsp_data[DESC_ESI_BIT],
    desc_rsp_data[DESC_BRS_BIT],
    desc_rsp_data[DESC_FDF_BIT],
    desc_rsp_data[DESC_BUS_LSB+:BUS_W]
  };

  cvy_egr_eth_fifo #(
      .DEPTH(DESC_DEPTH),
      .WIDTH(DESC_FIFO_W)
  ) u_desc_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(desc_rsp_valid),
      .push_data(desc_push_data),
      .pop(desc_pop),
      .head_valid(desc_valid),
      .head_data(desc_data),
      .count(unused_desc_fifo_count),
      .full(unused_desc_fifo_full)
  );

  cvy_egr_eth_fifo #(
      .DEPTH(FRAME_DEPTH),
      .WIDTH(FRAME_W)
  ) u_frame_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(frame_push),
      .push_data(frame_push_data),
      .pop(frame_pop),
      .head_valid(frame_valid),
      .head_data(frame_data),
      .count(unused_frame_fifo_count),
      .full(frame_full)
  );

  // PDU and handle FIFOs
  cvy_egr_eth_late_fifo #(
      .DEPTH(DESC_DEPTH),
      .WIDTH(PDU_W)
  ) u_pdu_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(pdu_push),
      .push_data(pdu_push_data),
      .pop(pdu_pop),
      .head_valid(pdu_valid),
      .head_data(pdu_data),
      .full(pdu_full)
  );

  cvy_egr_eth_late_fifo #(
      .DEPTH(HND_DEPTH),
      .WIDTH(CELL_IDX_W)
  ) u_hnd_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(hnd_push),
      .push_data(hnd_push_data),
      .pop(hnd_pop),
      .head_valid(hnd_valid),
      .head_data(hnd_data),
      .full(hnd_full)
  );

  cvy_egr_eth_fifo #(
      .DEPTH(NDEC_DEPTH),
      .WIDTH(COUNT_W)
  ) u_ndec_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(ndec_push),
      .push_data(ndec_push_data),
      .pop(ndec_pop),
      .head_valid(ndec_valid),
      .head_data(ndec_data),
      .count(unused_ndec_fifo_count),
      .full(ndec_full)
  );

  cvy_egr_eth_prep u_prep (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_tun_etype(cfg_tun_etype),
      .cfg_tun_udp_port(cfg_tun_udp_port),
      .cfg_tpl_udp(cfg_tpl_udp),
      .cfg_tpl_vlan_en(cfg_tpl_vlan_en),
      .cfg_tpl_dmac(cfg_tpl_dmac),
      .cfg_tpl_smac(cfg_tpl_smac),
      .cfg_tpl_vid(cfg_tpl_vid),
      .cfg_tpl_pcp(cfg_tpl_pcp),
      .cfg_tpl_ip_src(cfg_tpl_ip_src),
      .cfg_tpl_ip_dst(cfg_tpl_ip_dst),
      .cfg_tpl_udp_src(cfg_tpl_udp_src),
      .cfg_tpl_ttl(cfg_tpl_ttl),
      .cfg_tpl_tos(cfg_tpl_tos),
      .frame_valid(frame_valid),
      .frame_data(frame_data),
      .frame_pop(frame_pop),
      .prep_valid(prep_valid),
      .prep_take(prep_take),
      .prep_tunnel(prep_tunnel),
      .prep_len(prep_len),
      .prep_vlan_op(prep_vlan_op),
      .prep_vid(prep_vid),
      .prep_pcp(prep_pcp),
      .prep_count(prep_count),
      .prep_hdr(prep_hdr),
      .prep_hdr_len(prep_hdr_len),
      .prep_pad(prep_pad),
      .prep_sent_len(prep_sent_len)
  );

  cvy_egr_eth_chunk #(
      .PDU_HDR_BYTES(PDU_HDR_BYTES)
  ) u_chunk (
      .clk(clk),
      .rst_n(rst_n),
      .prep_valid(prep_valid),
      .prep_take(prep_take),
      .prep_tunnel(prep_tunnel),
      .prep_len(prep_len),
      .prep_vlan_op(prep_vlan_op),
      .prep_vid(prep_vid),
      .prep_pcp(prep_pcp),
      .prep_count(prep_count),
      .prep_hdr(prep_hdr),
      .prep_hdr_len(prep_hdr_len),
      .prep_pad(prep_pad),
      .prep_sent_len(prep_sent_len),
      .cell_valid(cell_valid),
      .cell_data(cell_data),
      .cell_pop(cell_pop),
      .pdu_valid(pdu_valid),
      .pdu_data(pdu_data),
      .pdu_pop(pdu_pop),
      .desc_valid(desc_valid),
      .desc_data(desc_data),
      .desc_pop(desc_pop),
      .cost_push(cost_push),
      .cost_data(cost_push_data),
      .ck_valid(ck_valid),
      .ck_ready(ck_ready),
      .ck_data(ck_data),
      .ck_count(ck_count),
      .ck_last(ck_last)
  );

  cvy_egr_eth_fifo #(
      .DEPTH(COST_DEPTH),
      .WIDTH(COST_W)
  ) u_cost_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(cost_push),
      .push_data(cost_push_data),
      .pop(cost_pop),
      .head_valid(cost_valid),
      .head_data(cost_data),
      .count(unused_cost_fifo_count),
      .full(unused_cost_fifo_full)
  );

  cvy_egr_eth_align u_align (
      .clk(clk),
      .rst_n(rst_n),
      .ck_valid(ck_valid),
      .ck_ready(ck_ready),
      .ck_data(ck_data),
      .ck_count(ck_count),
      .ck_last(ck_last),
      .beat_stop(beat_stop),
      .beat_push(beat_push),
      .beat_data(beat_push_data),
      .beat_keep(beat_push_keep),
      .beat_last(beat_push_last),
      .beat_first(beat_push_first)
  );

  // One beat may still be on its way into the FIFO. The stop flag is taken
  // from the next fill count, so the chunk stage reads it from a register.
  assign beat_count_next = beat_count + {{(BEAT_CNT_W - 1) {1'b0}}, beat_push} -
      {{(BEAT_CNT_W - 1) {1'b0}}, beat_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_stop <= 1'b0;
    end else begin
      beat_stop <= (beat_count_next >= BEAT_STOP);
    end
  end

  cvy_egr_eth_fifo #(
      .DEPTH(BEAT_DEPTH),
      .WIDTH(BEAT_FIFO_W),
      .SLOT_HEAD(1)
  ) u_beat_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(beat_push),
      .push_data({beat_push_first, beat_push_last, beat_push_keep, beat_push_data}),
      .pop(beat_pop),
      .head_valid(beat_valid),
      .head_data(beat_head),
      .count(beat_count),
      .full(unused_beat_fifo_full)
  );

  cvy_egr_eth_out u_out (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_port_speed(cfg_port_speed),
      .beat_valid(beat_valid),
      .beat_data(beat_head[0+:BEAT_W]),
      .beat_keep(beat_head[BEAT_W+:KEEP_W]),
      .beat_last(beat_head[BEAT_W+KEEP_W]),
      .beat_first(beat_head[BEAT_W+KEEP_W+1]),
      .beat_pop(beat_pop),
      .cost_valid(cost_valid),
      .cost_data(cost_data),
      .cost_pop(cost_pop),
      .tx_tdata(tx_tdata),
      .tx_tkeep(tx_tkeep),
      .tx_tvalid(tx_tvalid),
      .tx_tready(tx_tready),
      .tx_tlast(tx_tlast),
      .tx_tuser(tx_tuser),
      .sent(sent_valid)
  );

  cvy_egr_eth_dec #(
      .DROP_DEPTH(DROP_DEPTH)
  ) u_dec (
      .clk(clk),
      .rst_n(rst_n),
      .drop_push(drop_s2),
      .drop_handle(drop_handle_s2),
      .walk_valid(walk_valid),
      .walk_ready(walk_ready),
      .walk_handle(walk_handle),
      .sent(sent_valid),
      .ndec_valid(ndec_valid),
      .ndec_data(ndec_data),
      .ndec_pop(ndec_pop),
      .hnd_valid(hnd_valid),
      .hnd_data(hnd_data),
      .hnd_pop(hnd_pop),
      .ref_dec_valid(ref_dec_valid),
      .ref_dec_handle(ref_dec_handle),
      .drop_valid(drop_valid)
  );

endmodule
