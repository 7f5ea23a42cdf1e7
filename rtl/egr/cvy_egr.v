module cvy_egr (
    clk,
    rst_n,
    egr_init_done,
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
    rel_enq_valid,
    rel_enq_entry,
    egr_rd_req_valid,
    egr_rd_req_ready,
    egr_rd_req_cell,
    egr_rd_req_tag,
    buf_rd_rsp_valid,
    buf_rd_rsp_tag,
    buf_rd_rsp_data,
    buf_rd_rsp_next,
    egr_desc_rd_valid,
    egr_desc_rd_ready,
    egr_desc_rd_handle,
    egr_desc_rd_tag,
    buf_desc_rsp_valid,
    buf_desc_rsp_tag,
    buf_desc_rsp_data,
    egr_ref_dec_valid,
    egr_ref_dec_ready,
    egr_ref_dec_handle,
    egr_ref_dec_count,
    egr_drop_valid,
    egr_sent_valid,
    eth_tx_tdata,
    eth_tx_tkeep,
    eth_tx_tvalid,
    eth_tx_tready,
    eth_tx_tlast,
    eth_tx_tuser,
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
    can_tx_dlc
);

  `include "cvy_defs.vh"

  localparam NUM_REQ = NUM_PORT;
  localparam REQ_IDX_W = PORT_W;

  input wire clk;
  input wire rst_n;
  output reg egr_init_done;
  input wire [TIME_W-1:0] time_ns;
  input wire time_step;
  input wire [NUM_ETH-1:0] cfg_pack_en;
  input wire [31:0] cfg_flush_ns;
  input wire [NUM_ETH*4-1:0] cfg_port_speed;
  input wire [15:0] cfg_tun_etype;
  input wire [15:0] cfg_tun_udp_port;
  input wire [NUM_ETH-1:0] cfg_tpl_udp;
  input wire [NUM_ETH-1:0] cfg_tpl_vlan_en;
  input wire [NUM_ETH*ETH_CLASS_W-1:0] cfg_tpl_class;
  input wire [NUM_ETH*48-1:0] cfg_tpl_dmac;
  input wire [NUM_ETH*48-1:0] cfg_tpl_smac;
  input wire [NUM_ETH*VID_W-1:0] cfg_tpl_vid;
  input wire [NUM_ETH*PCP_W-1:0] cfg_tpl_pcp;
  input wire [NUM_ETH*32-1:0] cfg_tpl_ip_src;
  input wire [NUM_ETH*32-1:0] cfg_tpl_ip_dst;
  input wire [NUM_ETH*16-1:0] cfg_tpl_udp_src;
  input wire [NUM_ETH*8-1:0] cfg_tpl_ttl;
  input wire [NUM_ETH*8-1:0] cfg_tpl_tos;
  input wire [NUM_PORT-1:0] rel_enq_valid;
  input wire [NUM_PORT*ENQ_W-1:0] rel_enq_entry;
  output wire egr_rd_req_valid;
  input wire egr_rd_req_ready;
  output wire [CELL_IDX_W-1:0] egr_rd_req_cell;
  output wire [RD_TAG_W-1:0] egr_rd_req_tag;
  input wire buf_rd_rsp_valid;
  input wire [RD_TAG_W-1:0] buf_rd_rsp_tag;
  input wire [CELL_W-1:0] buf_rd_rsp_data;
  input wire [CELL_IDX_W-1:0] buf_rd_rsp_next;
  output wire egr_desc_rd_valid;
  input wire egr_desc_rd_ready;
  output wire [CELL_IDX_W-1:0] egr_desc_rd_handle;
  output wire [RD_TAG_W-1:0] egr_desc_rd_tag;
  input wire buf_desc_rsp_valid;
  input wire [RD_TAG_W-1:0] buf_desc_rsp_tag;
  input wire [DESC_W-1:0] buf_desc_rsp_data;
  output wire egr_ref_dec_valid;
  input wire egr_ref_dec_ready;
  output wire [CELL_IDX_W-1:0] egr_ref_dec_handle;
  output wire [PORT_W-1:0] egr_ref_dec_count;
  output wire [NUM_PORT-1:0] egr_drop_valid;
  output wire [NUM_PORT-1:0] egr_sent_valid;
  output wire [NUM_ETH*BEAT_W-1:0] eth_tx_tdata;
  output wire [NUM_ETH*KEEP_W-1:0] eth_tx_tkeep;
  output wire [NUM_ETH-1:0] eth_tx_tvalid;
  input wire [NUM_ETH-1:0] eth_tx_tready;
  output wire [NUM_ETH-1:0] eth_tx_tlast;
  output wire [NUM_ETH-1:0] eth_tx_tuser;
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

  // requesters: CAN buses 0 to 15, then Ethernet ports
  wire [NUM_REQ-1:0] rd_valid;
  wire [NUM_REQ-1:0] rd_ready;
  wire [NUM_REQ*CELL_IDX_W-1:0] rd_cell;
  wire [NUM_REQ-1:0] desc_valid;
  wire [NUM_REQ-1:0] desc_ready;
  wire [NUM_REQ*CELL_IDX_W-1:0] desc_handle;
  wire [NUM_REQ-1:0] drop_dec_valid;
  wire [NUM_REQ*CELL_IDX_W-1:0] drop_dec_handle;
  wire [NUM_REQ-1:0] done_dec_valid;
  wire [NUM_REQ*CELL_IDX_W-1:0] done_dec_handle;
  wire [REQ_IDX_W-1:0] rd_index;
  wire [REQ_IDX_W-1:0] desc_index;

  // responses, registered once and fanned out by tag
  reg rd_rsp_valid_s1;
  reg [RD_TAG_W-1:0] rd_rsp_tag_s1;
  reg [CELL_W-1:0] rd_rsp_data_s1;
  reg [CELL_IDX_W-1:0] rd_rsp_next_s1;
  reg desc_rsp_valid_s1;
  reg [RD_TAG_W-1:0] desc_rsp_tag_s1;
  reg [DESC_W-1:0] desc_rsp_data_s1;
  wire [NUM_REQ-1:0] rd_rsp_hit;
  wire [NUM_REQ-1:0] desc_rsp_hit;

  // The template class picks a queue in the enqueue cycle, so it is taken
  // from a register rather than straight from the register block.
  reg [NUM_ETH*ETH_CLASS_W-1:0] tpl_class_q;

  genvar b;
  genvar p;
  genvar r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_init_done <= 1'b0;
    end else begin
      egr_init_done <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tpl_class_q <= {(NUM_ETH * ETH_CLASS_W) {1'b0}};
    end else begin
      tpl_class_q <= cfg_tpl_class;
    end
  end

  // cell read port
  cvy_egr_rdarb #(
      .NUM(NUM_REQ),
      .WIDTH(CELL_IDX_W),
      .INDEX_W(REQ_IDX_W)
  ) u_rd_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(rd_valid),
      .req_ready(rd_ready),
      .req_data(rd_cell),
      .out_valid(egr_rd_req_valid),
      .out_ready(egr_rd_req_ready),
      .out_data(egr_rd_req_cell),
      .out_index(rd_index)
  );

  assign egr_rd_req_tag = {{(RD_TAG_W - REQ_IDX_W) {1'b0}}, rd_index};

  // descriptor read port
  cvy_egr_rdarb #(
      .NUM(NUM_REQ),
      .WIDTH(CELL_IDX_W),
      .INDEX_W(REQ_IDX_W)
  ) u_desc_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(desc_valid),
      .req_ready(desc_ready),
      .req_data(desc_handle),
      .out_valid(egr_desc_rd_valid),
      .out_ready(egr_desc_rd_ready),
      .out_data(egr_desc_rd_handle),
      .out_index(desc_index)
  );

  assign egr_desc_rd_tag = {{(RD_TAG_W - REQ_IDX_W) {1'b0}}, desc_index};

  // reference decrements, merged per handle
  cvy_egr_decmerge #(
      .NUM(NUM_REQ)
  ) u_dec_merge (
      .clk(clk),
      .rst_n(rst_n),
      .drop_valid(drop_dec_valid),
      .drop_handle(drop_dec_handle),
      .done_valid(done_dec_valid),
      .done_handle(done_dec_handle),
      .out_valid(egr_ref_dec_valid),
      .out_ready(egr_ref_dec_ready),
      .out_handle(egr_ref_dec_handle),
      .out_count(egr_ref_dec_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_rsp_valid_s1 <= 1'b0;
      rd_rsp_tag_s1 <= {RD_TAG_W{1'b0}};
      desc_rsp_valid_s1 <= 1'b0;
      desc_rsp_tag_s1 <= {RD_TAG_W{1'b0}};
    end else begin
      rd_rsp_valid_s1 <= buf_rd_rsp_valid;
      rd_rsp_tag_s1 <= buf_rd_rsp_tag;
      desc_rsp_valid_s1 <= buf_desc_rsp_valid;
      desc_rsp_tag_s1 <= buf_desc_rsp_tag;
    end
  end

  // The data registers load in every cycle, because every reader takes them
  // only under the registered valid flag. The valid inputs then reach no
  // wide enable.
  always @(posedge clk) begin
    rd_rsp_data_s1 <= buf_rd_rsp_data;
    rd_rsp_next_s1 <= buf_rd_rsp_next;
    desc_rsp_data_s1 <= buf_desc_rsp_data;
  end

  generate
    for (r = 0; r < NUM_REQ; r = r + 1) begin : g_rsp
      assign rd_rsp_hit[r]   = rd_rsp_valid_s1 && (rd_rsp_tag_s1 == r);
      assign desc_rsp_hit[r] = desc_rsp_valid_s1 && (desc_rsp_tag_s1 == r);
    end
  endgenerate

  // CAN buses
  generate
    for (b = 0; b < NUM_CAN; b = b + 1) begin : g_can
      cvy_egr_can u_can (
          .clk(clk),
          .rst_n(rst_n),
          .enq_valid(rel_enq_valid[b]),
          .enq_entry(rel_enq_entry[b*ENQ_W+:ENQ_W]),
          .desc_req_valid(desc_valid[b]),
          .desc_req_ready(desc_ready[b]),
          .desc_req_handle(desc_handle[b*CELL_IDX_W+:CELL_IDX_W]),
          .desc_rsp_valid(desc_rsp_hit[b]),
          .desc_rsp_data(desc_rsp_data_s1),
          .rd_req_valid(rd_valid[b]),
          .rd_req_ready(rd_ready[b]),
          .rd_req_cell(rd_cell[b*CELL_IDX_W+:CELL_IDX_W]),
          .rd_rsp_valid(rd_rsp_hit[b]),
          .rd_rsp_data(rd_rsp_data_s1),
          .rd_rsp_next(rd_rsp_next_s1),
          .drop_dec_valid(drop_dec_valid[b]),
          .drop_dec_handle(drop_dec_handle[b*CELL_IDX_W+:CELL_IDX_W]),
          .done_dec_valid(done_dec_valid[b]),
          .done_dec_handle(done_dec_handle[b*CELL_IDX_W+:CELL_IDX_W]),
          .drop_valid(egr_drop_valid[b]),
          .sent_valid(egr_sent_valid[b]),
          .can_tx_valid(can_tx_valid[b]),
          .can_tx_ready(can_tx_ready[b]),
          .can_tx_data(can_tx_data[b*BEAT_W+:BEAT_W]),
          .can_tx_last(can_tx_last[b]),
          .can_tx_error(can_tx_error[b]),
          .can_tx_id(can_tx_id[b*CAN_ID_W+:CAN_ID_W]),
          .can_tx_ide(can_tx_ide[b]),
          .can_tx_fdf(can_tx_fdf[b]),
          .can_tx_brs(can_tx_brs[b]),
          .can_tx_esi(can_tx_esi[b]),
          .can_tx_dlc(can_tx_dlc[b*DLC_W+:DLC_W])
      );
    end
  endgenerate

  // Ethernet ports
  generate
    for (p = 0; p < NUM_ETH; p = p + 1) begin : g_eth
      localparam integer REQ = PORT_ETH0 + p;

      // drops, walks and sent frames share one stream into the table
      assign drop_dec_valid[REQ] = 1'b0;
      assign drop_dec_handle[REQ*CELL_IDX_W+:CELL_IDX_W] = {CELL_IDX_W{1'b0}};

      cvy_egr_eth u_eth (
          .clk(clk),
          .rst_n(rst_n),
          .time_ns(time_ns),
          .time_step(time_step),
          .cfg_pack_en(cfg_pack_en[p]),
          .cfg_flush_ns(cfg_flush_ns),
          .cfg_port_speed(cfg_port_speed[p*4+:4]),
          .cfg_tun_etype(cfg_tun_etype),
          .cfg_tun_udp_port(cfg_tun_udp_port),
          .cfg_tpl_udp(cfg_tpl_udp[p]),
          .cfg_tpl_vlan_en(cfg_tpl_vlan_en[p]),
          .cfg_tpl_class(tpl_class_q[p*ETH_CLASS_W+:ETH_CLASS_W]),
          .cfg_tpl_dmac(cfg_tpl_dmac[p*48+:48]),
          .cfg_tpl_smac(cfg_tpl_smac[p*48+:48]),
          .cfg_tpl_vid(cfg_tpl_vid[p*VID_W+:VID_W]),
          .cfg_tpl_pcp(cfg_tpl_pcp[p*PCP_W+:PCP_W]),
          .cfg_tpl_ip_src(cfg_tpl_ip_src[p*32+:32]),
          .cfg_tpl_ip_dst(cfg_tpl_ip_dst[p*32+:32]),
          .cfg_tpl_udp_src(cfg_tpl_udp_src[p*16+:16]),
          .cfg_tpl_ttl(cfg_tpl_ttl[p*8+:8]),
          .cfg_tpl_tos(cfg_tpl_tos[p*8+:8]),
          .enq_valid(rel_enq_valid[REQ]),
          .enq_entry(rel_enq_entry[REQ*ENQ_W+:ENQ_W]),
          .rd_req_valid(rd_valid[REQ]),
          .rd_req_ready(rd_ready[REQ]),
          .rd_req_cell(rd_cell[REQ*CELL_IDX_W+:CELL_IDX_W]),
          .rd_rsp_valid(rd_rsp_hit[REQ]),
          .rd_rsp_data(rd_rsp_data_s1),
          .rd_rsp_next(rd_rsp_next_s1),
          .desc_req_valid(desc_valid[REQ]),
          .desc_req_ready(desc_ready[REQ]),
          .desc_req_handle(desc_handle[REQ*CELL_IDX_W+:CELL_IDX_W]),
          .desc_rsp_valid(desc_rsp_hit[REQ]),
          .desc_rsp_data(desc_rsp_data_s1),
          .ref_dec_valid(done_dec_valid[REQ]),
          .ref_dec_handle(done_dec_handle[REQ*CELL_IDX_W+:CELL_IDX_W]),
          .drop_valid(egr_drop_valid[REQ]),
          .sent_valid(egr_sent_valid[REQ]),
          .tx_tdata(eth_tx_tdata[p*BEAT_W+:BEAT_W]),
          .tx_tkeep(eth_tx_tkeep[p*KEEP_W+:KEEP_W]),
          .tx_tvalid(eth_tx_tvalid[p]),
          .tx_tready(eth_tx_tready[p]),
          .tx_tlast(eth_tx_tlast[p]),
          .tx_tuser(eth_tx_tuser[p])
      );
    end
  endgenerate

endmodule
