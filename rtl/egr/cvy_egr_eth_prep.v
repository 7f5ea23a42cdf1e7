module cvy_egr_eth_prep (
    clk,
    rst_n,
    cfg_tun_etype,
    cfg_tun_udp_port,
    cfg_tpl_udp,
    cfg_tpl_vlan_en,
    cfg_tpl_dmac,
    cfg_tpl_smac,
    cfg_tpl_vid,
    cfg_tpl_pcp,
    cfg_tpl_ip_src,
    cfg_tpl_ip_dst,
    cfg_tpl_udp_src,
    cfg_tpl_ttl,
    cfg_tpl_tos,
    frame_valid,
    frame_data,
    frame_pop,
    prep_valid,
    prep_take,
    prep_tunnel,
    prep_len,
    prep_vlan_op,
    prep_vid,
    prep_pcp,
    prep_count,
    prep_hdr,
    prep_hdr_len,
    prep_pad,
    prep_sent_len
);

  `include "cvy_defs.vh"

  localparam COUNT_W = 6;
  localparam FRAME_W = 1 + PCP_W + VID_W + VLAN_OP_W + LEN_W;
  localparam HDR_BYTES = 48;
  localparam HDR_W = HDR_BYTES * 8;
  localparam HDR_LEN_W = 6;
  localparam PAD_W = 6;
  localparam SUM_W = 20;
  localparam PHASE_W = 3;
  localparam GROUP_W = 16;
  localparam GROUPS = HDR_W / GROUP_W;
  localparam [PHASE_W-1:0] PHASE_LAST = 3'd4;
  localparam [LEN_W-1:0] L2_PLAIN = 14;
  localparam [LEN_W-1:0] L2_TAGGED = 18;
  localparam [LEN_W-1:0] IP_UDP_BYTES = 28;
  localparam [LEN_W-1:0] UDP_BYTES = 8;
  localparam [LEN_W-1:0] MIN_LEN = MIN_FRAME;
  localparam [15:0] ETYPE_IPV4 = 16'h0800;
  localparam [15:0] TPID_CTAG = 16'h8100;
  localparam [7:0] IP_VER_IHL = 8'h45;
  localparam [7:0] IP_PROTO_UDP = 8'h11;

  input wire clk;
  input wire rst_n;
  input wire [15:0] cfg_tun_etype;
  input wire [15:0] cfg_tun_udp_port;
  input wire cfg_tpl_udp;
  input wire cfg_tpl_vlan_en;
  input wire [47:0] cfg_tpl_dmac;
  input wire [47:0] cfg_tpl_smac;
  input wire [VID_W-1:0] cfg_tpl_vid;
  input wire [PCP_W-1:0] cfg_tpl_pcp;
  input wire [31:0] cfg_tpl_ip_src;
  input wire [31:0] cfg_tpl_ip_dst;
  input wire [15:0] cfg_tpl_udp_src;
  input wire [7:0] cfg_tpl_ttl;
  input wire [7:0] cfg_tpl_tos;
  input wire frame_valid;
  input wire [FRAME_W-1:0] frame_data;
  output wire frame_pop;
  output reg prep_valid;
  input wire prep_take;
  output reg prep_tunnel;
  output reg [LEN_W-1:0] prep_len;
  output reg [VLAN_OP_W-1:0] prep_vlan_op;
  output reg [VID_W-1:0] prep_vid;
  output reg [PCP_W-1:0] prep_pcp;
  output reg [COUNT_W-1:0] prep_count;
  output wire [HDR_W-1:0] prep_hdr;
  output reg [HDR_LEN_W-1:0] prep_hdr_len;
  output reg [PAD_W-1:0] prep_pad;
  output reg [LEN_W-1:0] prep_sent_len;

  // The configuration inputs are copied into plain registers first, so that
  // the hold buffers behind the unit's inputs stay off the checksum adders. A
  // write then takes effect one cycle later, which is allowed because these
  // registers are written only while no frame that uses them is in flight.
  reg [15:0] tun_etype;
  reg [15:0] tun_udp_port;
  reg tpl_udp;
  reg tpl_vlan_en;
  reg [47:0] tpl_dmac;
  reg [47:0] tpl_smac;
  reg [VID_W-1:0] tpl_vid;
  reg [PCP_W-1:0] tpl_pcp;
  reg [31:0] tpl_ip_src;
  reg [31:0] tpl_ip_dst;
  reg [15:0] tpl_udp_src;
  reg [7:0] tpl_ttl;
  reg [7:0] tpl_tos;

  // template checksum terms, refreshed every cycle
  reg [17:0] base_a_s1;
  reg [16:0] base_b_s1;
  reg [18:0] base_s2;

  // frame in preparation
  reg busy;
  reg [PHASE_W-1:0] phase;
  reg tunnel;
  reg [LEN_W-1:0] len;
  reg [VLAN_OP_W-1:0] vlan_op;
  reg [VID_W-1:0] vid;
  reg [PCP_W-1:0] pcp;
  reg udp;
  reg vlan_en;
  reg [LEN_W-1:0] l2_len;
  reg [LEN_W-1:0] total;
  reg [15:0] ip_total;
  reg [15:0] udp_len;
  reg [HDR_LEN_W-1:0] hdr_len;
  reg [SUM_W-1:0] sum;
  reg [16:0] fold;
  reg [PAD_W-1:0] pad;
  reg [LEN_W-1:0] sent_len;

  wire [COUNT_W-1:0] count;
  wire [LEN_W-1:0] ip_udp;
  wire [15:0] csum;
  wire [159:0] ip_hdr;
  wire [63:0] udp_hdr;
  wire [247:0] rest;
  wire [HDR_W-1:0] hdr_be;
  wire [HDR_W-1:0] hdr_le;
  wire load;

  // The pending header is taken from the frame registers in the cycle after
  // its load, and from hdr_held, a copy of the output, in every later cycle.
  // The frame registers still hold that frame then, because the next pop comes
  // in that cycle at the earliest. The select is a register copy of the load
  // for each 16 bits, so the late prep_take reaches only the copies. The
  // copies carry keep, or synthesis joins them.
  (* keep *) reg [GROUPS-1:0] hdr_fresh;
  reg [HDR_W-1:0] hdr_held;

  genvar b;
  genvar group;

  assign count  = vid[COUNT_W-1:0];
  assign ip_udp = udp ? IP_UDP_BYTES : {LEN_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tun_etype <= 16'd0;
      tun_udp_port <= 16'd0;
      tpl_udp <= 1'b0;
      tpl_vlan_en <= 1'b0;
      tpl_dmac <= 48'd0;
      tpl_smac <= 48'd0;
      tpl_vid <= {VID_W{1'b0}};
      tpl_pcp <= {PCP_W{1'b0}};
      tpl_ip_src <= 32'd0;
      tpl_ip_dst <= 32'd0;
      tpl_udp_src <= 16'd0;
      tpl_ttl <= 8'd0;
      tpl_tos <= 8'd0;
    end else begin
      tun_etype <= cfg_tun_etype;
      tun_udp_port <= cfg_tun_udp_port;
      tpl_udp <= cfg_tpl_udp;
      tpl_vlan_en <= cfg_tpl_vlan_en;
      tpl_dmac <= cfg_tpl_dmac;
      tpl_smac <= cfg_tpl_smac;
      tpl_vid <= cfg_tpl_vid;
      tpl_pcp <= cfg_tpl_pcp;
      tpl_ip_src <= cfg_tpl_ip_src;
      tpl_ip_dst <= cfg_tpl_ip_dst;
      tpl_udp_src <= cfg_tpl_udp_src;
      tpl_ttl <= cfg_tpl_ttl;
      tpl_tos <= cfg_tpl_tos;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_a_s1 <= 18'd0;
      base_b_s1 <= 17'd0;
      base_s2   <= 19'd0;
    end else begin
      base_a_s1 <= {2'b00, IP_VER_IHL, tpl_tos} + {2'b00, tpl_ttl, IP_PROTO_UDP} +
          {2'b00, tpl_ip_src[31:16]} + {2'b00, tpl_ip_src[15:0]};
      base_b_s1 <= {1'b0, tpl_ip_dst[31:16]} + {1'b0, tpl_ip_dst[15:0]};
      base_s2 <= {1'b0, base_a_s1} + {2'b00, base_b_s1};
    end
  end

  assign frame_pop = frame_valid && !busy;
  assign load = busy && (phase == PHASE_LAST) && (!prep_valid || prep_take);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      phase <= {PHASE_W{1'b0}};
      tunnel <= 1'b0;
      len <= {LEN_W{1'b0}};
      vlan_op <= {VLAN_OP_W{1'b0}};
      vid <= {VID_W{1'b0}};
      pcp <= {PCP_W{1'b0}};
      udp <= 1'b0;
      vlan_en <= 1'b0;
      l2_len <= {LEN_W{1'b0}};
      total <= {LEN_W{1'b0}};
      ip_total <= 16'd0;
      udp_len <= 16'd0;
      hdr_len <= {HDR_LEN_W{1'b0}};
      sum <= {SUM_W{1'b0}};
      fold <= 17'd0;
      pad <= {PAD_W{1'b0}};
      sent_len <= {LEN_W{1'b0}};
    end else begin
      if (frame_pop) begin
        busy <= 1'b1;
        phase <= {PHASE_W{1'b0}};
        {tunnel, pcp, vid, vlan_op, len} <= frame_data;
        udp <= tpl_udp;
        vlan_en <= tpl_vlan_en;
        l2_len <= tpl_vlan_en ? L2_TAGGED : L2_PLAIN;
      end else if (busy && (phase != PHASE_LAST)) begin
        phase <= phase + 1'b1;
      end else if (load) begin
        busy <= 1'b0;
      end

      // lengths
      if (busy && (phase == 3'd0)) begin
        total <= l2_len + ip_udp + len;
        ip_total <= {{(16 - LEN_W) {1'b0}}, len + IP_UDP_BYTES};
        udp_len <= {{(16 - LEN_W) {1'b0}}, len + UDP_BYTES};
        hdr_len <= l2_len[HDR_LEN_W-1:0] + ip_udp[HDR_LEN_W-1:0] + 1'b1;
      end

      // checksum sum, padding
      if (busy && (phase == 3'd1)) begin
        sum <= {1'b0, base_s2} + {4'd0, ip_total};
        if (total < MIN_LEN) begin
          pad <= MIN_LEN[PAD_W-1:0] - total[PAD_W-1:0];
          sent_len <= MIN_LEN;
        end else begin
          pad <= {PAD_W{1'b0}};
          sent_len <= total;
        end
      end

      // end-around carries
      if (busy && (phase == 3'd2)) begin
        fold <= {1'b0, sum[15:0]} + {13'd0, sum[SUM_W-1:16]};
      end
      if (busy && (phase == 3'd3)) begin
        fold <= {1'b0, fold[15:0]} + {16'd0, fold[16]};
      end
    end
  end

  // header bytes in wire order, first byte in the top bits
  assign csum = ~fold[15:0];
  assign ip_hdr = {
    IP_VER_IHL,
    tpl_tos,
    ip_total,
    16'h0000,
    16'h0000,
    tpl_ttl,
    IP_PROTO_UDP,
    csum,
    tpl_ip_src,
    tpl_ip_dst
  };
  assign udp_hdr = {tpl_udp_src, tun_udp_port, udp_len, 16'h0000};
  assign rest = udp ? {ETYPE_IPV4, ip_hdr, udp_hdr, 2'b00, count} :
      {tun_etype, 2'b00, count, 224'd0};
  assign hdr_be = vlan_en ?
      {tpl_dmac, tpl_smac, TPID_CTAG, tpl_pcp, 1'b0, tpl_vid, rest, 8'h00} :
      {tpl_dmac, tpl_smac, rest, 40'd0};

  generate
    for (b = 0; b < HDR_BYTES; b = b + 1) begin : g_byte
      assign hdr_le[b*8+:8] = hdr_be[HDR_W-1-b*8-:8];
    end
  endgenerate

  // pending header
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      assign prep_hdr[group*GROUP_W+:GROUP_W] = hdr_fresh[group] ?
          hdr_le[group*GROUP_W+:GROUP_W] : hdr_held[group*GROUP_W+:GROUP_W];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_fresh <= {GROUPS{1'b0}};
      hdr_held <= {HDR_W{1'b0}};
    end else begin
      hdr_fresh <= {GROUPS{load}};
      hdr_held <= prep_hdr;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_valid <= 1'b0;
      prep_tunnel <= 1'b0;
      prep_len <= {LEN_W{1'b0}};
      prep_vlan_op <= {VLAN_OP_W{1'b0}};
      prep_vid <= {VID_W{1'b0}};
      prep_pcp <= {PCP_W{1'b0}};
      prep_count <= {COUNT_W{1'b0}};
      prep_hdr_len <= {HDR_LEN_W{1'b0}};
      prep_pad <= {PAD_W{1'b0}};
      prep_sent_len <= {LEN_W{1'b0}};
    end else begin
      if (load) begin
        prep_valid <= 1'b1;
        prep_tunnel <= tunnel;
        prep_len <= len;
        prep_vlan_op <= vlan_op;
        prep_vid <= vid;
        prep_pcp <= pcp;
        prep_count <= count;
        prep_hdr_len <= hdr_len;
        prep_pad <= pad;
        prep_sent_len <= sent_len;
      end else if (prep_take) begin
        prep_valid <= 1'b0;
      end
    end
  end

endmodule
