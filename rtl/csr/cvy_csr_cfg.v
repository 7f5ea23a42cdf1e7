module cvy_csr_cfg (
    clk,
    rst_n,
    wr_en,
    addr,
    wdata,
    strb,
    rd_hit,
    rd_data,
    cfg_tun_etype,
    cfg_tun_udp_port,
    cfg_tun_etype_en,
    cfg_tun_udp_en,
    cfg_pack_en,
    cfg_flush_ns,
    cfg_port_speed,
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
    cfg_delay_ns,
    cfg_rate_mode,
    cfg_rate_cost,
    cfg_rate_burst
);

  `include "cvy_defs.vh"
  `include "cvy_regs.vh"

  localparam [31:0] TUN_CFG_RESET = ({16'd0, TUN_ETYPE_RESET} << TUN_CFG_ETYPE_LSB) |
      ({16'd0, TUN_UDP_PORT_RESET} << TUN_CFG_UDP_PORT_LSB);
  localparam [3:0] PORT_SPEED_MAX = 4'd10;

  // template fields not named in the register include
  localparam VLAN_VID_LSB = 0;
  localparam VLAN_PCP_LSB = 12;
  localparam IP_TTL_LSB = 0;
  localparam IP_TOS_LSB = 8;
  localparam UDP_SPORT_LSB = 0;
  localparam PORT_SHIFT = $clog2(REG_PORT_STRIDE);
  localparam PORT_SEL_W = $clog2(NUM_ETH);
  localparam [APB_ADDR_W-1:0] PORT_END = REG_PORT_BASE + NUM_ETH * REG_PORT_STRIDE;
  localparam [APB_ADDR_W-1:0] OFFSET_MASK = REG_PORT_STRIDE - 1;
  localparam PROF_SHIFT = $clog2(REG_RATE_STRIDE);
  localparam [APB_ADDR_W-1:0] RATE_END = REG_RATE_BASE + NUM_PROF * REG_RATE_STRIDE;
  localparam [APB_ADDR_W-1:0] RATE_OFFSET_MASK = REG_RATE_STRIDE - 1;

  input wire clk;
  input wire rst_n;
  input wire wr_en;
  input wire [APB_ADDR_W-1:0] addr;
  input wire [APB_DATA_W-1:0] wdata;
  input wire [APB_DATA_W/8-1:0] strb;
  output reg rd_hit;
  output reg [APB_DATA_W-1:0] rd_data;
  output wire [15:0] cfg_tun_etype;
  output wire [15:0] cfg_tun_udp_port;
  output wire cfg_tun_etype_en;
  output wire cfg_tun_udp_en;
  output wire [NUM_ETH-1:0] cfg_pack_en;
  output wire [31:0] cfg_flush_ns;
  output wire [NUM_ETH*4-1:0] cfg_port_speed;
  output reg [NUM_ETH-1:0] cfg_tpl_udp;
  output reg [NUM_ETH-1:0] cfg_tpl_vlan_en;
  output reg [NUM_ETH*ETH_CLASS_W-1:0] cfg_tpl_class;
  output reg [NUM_ETH*48-1:0] cfg_tpl_dmac;
  output reg [NUM_ETH*48-1:0] cfg_tpl_smac;
  output reg [NUM_ETH*VID_W-1:0] cfg_tpl_vid;
  output reg [NUM_ETH*PCP_W-1:0] cfg_tpl_pcp;
  output reg [NUM_ETH*32-1:0] cfg_tpl_ip_src;
  output reg [NUM_ETH*32-1:0] cfg_tpl_ip_dst;
  output reg [NUM_ETH*16-1:0] cfg_tpl_udp_src;
  output reg [NUM_ETH*8-1:0] cfg_tpl_ttl;
  output reg [NUM_ETH*8-1:0] cfg_tpl_tos;
  output wire [DELAY_CLASSES*32-1:0] cfg_delay_ns;
  output reg [NUM_PROF*RATE_MODE_W-1:0] cfg_rate_mode;
  output reg [NUM_PROF*RATE_COST_W-1:0] cfg_rate_cost;
  output reg [NUM_PROF*RATE_BURST_W-1:0] cfg_rate_burst;

  reg [31:0] tun_cfg_q;
  reg [31:0] tun_flush_q;
  reg [NUM_ETH-1:0] pack_q;
  reg etype_en_q;
  reg udp_en_q;
  reg [NUM_ETH*4-1:0] port_speed_q;
  reg [DELAY_CLASSES*32-1:0] delay_q;

  wire port_block;
  wire [PORT_SEL_W-1:0] port;
  wire [APB_ADDR_W-1:0] offset;
  wire [31:0] new_word;
  wire rate_block;
  wire [PROF_W-1:0] profile;
  wire [APB_ADDR_W-1:0] rate_offset;

  function [31:0] merge;
    input [31:0] old;
    input [31:0] data;
    input [3:0] lanes;
    reg [31:0] lane_mask;
    begin
      lane_mask = {{8{lanes[3]}}, {8{lanes[2]}}, {8{lanes[1]}}, {8{lanes[0]}}};
      merge = (data & lane_mask) | (old & ~lane_mask);
    end
  endfunction

  assign port_block = addr >= REG_PORT_BASE && addr < PORT_END;
  assign port = addr[PORT_SHIFT+:PORT_SEL_W];
  assign offset = addr & OFFSET_MASK;
  assign rate_block = addr >= REG_RATE_BASE && addr < RATE_END;
  assign profile = addr[PROF_SHIFT+:PROF_W];
  assign rate_offset = addr & RATE_OFFSET_MASK;

  // byte lanes not written keep the value read back
  assign new_word = merge(rd_data, wdata, strb);

  // tunnel registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tun_cfg_q <= TUN_CFG_RESET;
      tun_flush_q <= TUN_FLUSH_RESET;
      pack_q <= {NUM_ETH{1'b0}};
      etype_en_q <= 1'b0;
      udp_en_q <= 1'b0;
    end else if (wr_en) begin
      if (addr == REG_TUN_CFG) begin
        tun_cfg_q <= new_word;
      end
      if (addr == REG_TUN_FLUSH) begin
        tun_flush_q <= new_word;
      end
      if (addr == REG_TUN_CTRL) begin
        pack_q <= new_word[TUN_CTRL_PACK_LSB+:NUM_ETH];
        etype_en_q <= new_word[TUN_CTRL_ETYPE_EN_BIT];
        udp_en_q <= new_word[TUN_CTRL_UDP_EN_BIT];
      end
    end
  end

  assign cfg_tun_etype = tun_cfg_q[TUN_CFG_ETYPE_LSB+:16];
  assign cfg_tun_udp_port = tun_cfg_q[TUN_CFG_UDP_PORT_LSB+:16];
  assign cfg_tun_etype_en = etype_en_q;
  assign cfg_tun_udp_en = udp_en_q;
  assign cfg_pack_en = pack_q;
  assign cfg_flush_ns = tun_flush_q;

  // delay classes, 500 ns doubling per class up to 20 us
  genvar class_index;
  generate
    for (class_index = 0; class_index < DELAY_CLASSES; class_index = class_index + 1) begin : g_delay
      localparam [31:0] DELAY_RESET = (DELAY_MIN_NS << class_index) > DELAY_MAX_NS ?
          DELAY_MAX_NS : (DELAY_MIN_NS << class_index);
      wire [31:0] stored;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          delay_q[class_index*32+:32] <= DELAY_RESET;
        end else if (wr_en && addr == REG_DELAY_BASE + 4 * class_index) begin
          delay_q[class_index*32+:32] <= new_word;
        end
      end

      assign stored = delay_q[class_index*32+:32];
      assign cfg_delay_ns[class_index*32+:32] =
          stored < DELAY_MIN_NS ? DELAY_MIN_NS : (stored > DELAY_MAX_NS ? DELAY_MAX_NS : stored);
    end
  endgenerate

  // rate profiles
  genvar profile_index;
  generate
    for (profile_index = 0; profile_index < NUM_PROF; profile_index = profile_index + 1) begin : g_rate
      wire profile_wr;

      assign profile_wr = wr_en && rate_block && profile == profile_index;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cfg_rate_mode[profile_index*RATE_MODE_W+:RATE_MODE_W] <= RATE_OFF;
          cfg_rate_cost[profile_index*RATE_COST_W+:RATE_COST_W] <= {RATE_COST_W{1'b0}};
          cfg_rate_burst[profile_index*RATE_BURST_W+:RATE_BURST_W] <= {RATE_BURST_W{1'b0}};
        end else if (profile_wr) begin
          case (rate_offset)
            REG_RATE_MODE:
            cfg_rate_mode[profile_index*RATE_MODE_W+:RATE_MODE_W] <= new_word[RATE_MODE_W-1:0];
            REG_RATE_COST: cfg_rate_cost[profile_index*RATE_COST_W+:RATE_COST_W] <= new_word;
            REG_RATE_BURST: cfg_rate_burst[profile_index*RATE_BURST_W+:RATE_BURST_W] <= new_word;
            default: begin
            end
          endcase
        end
      end
    end
  endgenerate

  // per-port templates
  genvar index;
  generate
    for (index = 0; index < NUM_ETH; index = index + 1) begin : g_port
      wire port_wr;
      wire [3:0] speed;

      assign port_wr = wr_en && port_block && port == index;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          port_speed_q[index*4+:4] <= PORT_SPEED_RESET;
          cfg_tpl_udp[index] <= 1'b0;
          cfg_tpl_vlan_en[index] <= 1'b0;
          cfg_tpl_class[index*ETH_CLASS_W+:ETH_CLASS_W] <= {ETH_CLASS_W{1'b0}};
          cfg_tpl_dmac[index*48+:48] <= 48'd0;
          cfg_tpl_smac[index*48+:48] <= 48'd0;
          cfg_tpl_vid[index*VID_W+:VID_W] <= {VID_W{1'b0}};
          cfg_tpl_pcp[index*PCP_W+:PCP_W] <= {PCP_W{1'b0}};
          cfg_tpl_ip_src[index*32+:32] <= 32'd0;
          cfg_tpl_ip_dst[index*32+:32] <= 32'd0;
          cfg_tpl_udp_src[index*16+:16] <= 16'd0;
          cfg_tpl_ttl[index*8+:8] <= TPL_TTL_RESET;
          cfg_tpl_tos[index*8+:8] <= 8'd0;
        end else if (port_wr) begin
          case (offset)
            REG_PORT_SPEED: begin
              port_speed_q[index*4+:4] <= new_word[3:0];
            end
            REG_TPL_CTRL: begin
              cfg_tpl_udp[index] <= new_word[TPL_CTRL_UDP_BIT];
              cfg_tpl_vlan_en[index] <= new_word[TPL_CTRL_VLAN_BIT];
              cfg_tpl_class[index*ETH_CLASS_W+:ETH_CLASS_W] <= new_word[TPL_CTRL_CLASS_LSB+:ETH_CLASS_W];
            end
            REG_TPL_DMAC_LO: cfg_tpl_dmac[index*48+:32] <= new_word;
            REG_TPL_DMAC_HI: cfg_tpl_dmac[index*48+32+:16] <= new_word[15:0];
            REG_TPL_SMAC_LO: cfg_tpl_smac[index*48+:32] <= new_word;
            REG_TPL_SMAC_HI: cfg_tpl_smac[index*48+32+:16] <= new_word[15:0];
            REG_TPL_VLAN: begin
              cfg_tpl_vid[index*VID_W+:VID_W] <= new_word[VLAN_VID_LSB+:VID_W];
              cfg_tpl_pcp[index*PCP_W+:PCP_W] <= new_word[VLAN_PCP_LSB+:PCP_W];
            end
            REG_TPL_IP_SRC: cfg_tpl_ip_src[index*32+:32] <= new_word;
            REG_TPL_IP_DST: cfg_tpl_ip_dst[index*32+:32] <= new_word;
            REG_TPL_UDP: cfg_tpl_udp_src[index*16+:16] <= new_word[UDP_SPORT_LSB+:16];
            REG_TPL_IP: begin
              cfg_tpl_ttl[index*8+:8] <= new_word[IP_TTL_LSB+:8];
              cfg_tpl_tos[index*8+:8] <= new_word[IP_TOS_LSB+:8];
            end
            default: begin
            end
          endcase
        end
      end

      // 0 and anything above 10 run at 10 Gb/s
      assign speed = port_speed_q[index*4+:4];
      assign cfg_port_speed[index*4+:4] =
          (speed == 4'd0 || speed > PORT_SPEED_MAX) ? PORT_SPEED_MAX : speed;
    end
  endgenerate

  // read back, reserved bits as zero
  always @* begin
    rd_hit  = 1'b1;
    rd_data = 32'd0;
    if (port_block) begin
      case (offset)
        REG_PORT_SPEED: rd_data[3:0] = port_speed_q[port*4+:4];
        REG_TPL_CTRL: begin
          rd_data[TPL_CTRL_UDP_BIT] = cfg_tpl_udp[port];
          rd_data[TPL_CTRL_VLAN_BIT] = cfg_tpl_vlan_en[port];
          rd_data[TPL_CTRL_CLASS_LSB+:ETH_CLASS_W] = cfg_tpl_class[port*ETH_CLASS_W+:ETH_CLASS_W];
        end
        REG_TPL_DMAC_LO: rd_data = cfg_tpl_dmac[port*48+:32];
        REG_TPL_DMAC_HI: rd_data[15:0] = cfg_tpl_dmac[port*48+32+:16];
        REG_TPL_SMAC_LO: rd_data = cfg_tpl_smac[port*48+:32];
        REG_TPL_SMAC_HI: rd_data[15:0] = cfg_tpl_smac[port*48+32+:16];
        REG_TPL_VLAN: begin
          rd_data[VLAN_VID_LSB+:VID_W] = cfg_tpl_vid[port*VID_W+:VID_W];
          rd_data[VLAN_PCP_LSB+:PCP_W] = cfg_tpl_pcp[port*PCP_W+:PCP_W];
        end
        REG_TPL_IP_SRC: rd_data = cfg_tpl_ip_src[port*32+:32];
        REG_TPL_IP_DST: rd_data = cfg_tpl_ip_dst[port*32+:32];
        REG_TPL_UDP: rd_data[UDP_SPORT_LSB+:16] = cfg_tpl_udp_src[port*16+:16];
        REG_TPL_IP: begin
          rd_data[IP_TTL_LSB+:8] = cfg_tpl_ttl[port*8+:8];
          rd_data[IP_TOS_LSB+:8] = cfg_tpl_tos[port*8+:8];
        end
        default: rd_hit = 1'b0;
      endcase
    end else if (rate_block) begin
      case (rate_offset)
        REG_RATE_MODE: rd_data[RATE_MODE_W-1:0] = cfg_rate_mode[profile*RATE_MODE_W+:RATE_MODE_W];
        REG_RATE_COST: rd_data = cfg_rate_cost[profile*RATE_COST_W+:RATE_COST_W];
        REG_RATE_BURST: rd_data = cfg_rate_burst[profile*RATE_BURST_W+:RATE_BURST_W];
        default: rd_hit = 1'b0;
      endcase
    end else begin
      case (addr)
        REG_TUN_CFG: rd_data = tun_cfg_q;
        REG_TUN_FLUSH: rd_data = tun_flush_q;
        REG_DELAY_BASE + 16'h0000: rd_data = delay_q[0*32+:32];
        REG_DELAY_BASE + 16'h0004: rd_data = delay_q[1*32+:32];
        REG_DELAY_BASE + 16'h0008: rd_data = delay_q[2*32+:32];
        REG_DELAY_BASE + 16'h000c: rd_data = delay_q[3*32+:32];
        REG_DELAY_BASE + 16'h0010: rd_data = delay_q[4*32+:32];
        REG_DELAY_BASE + 16'h0014: rd_data = delay_q[5*32+:32];
        REG_DELAY_BASE + 16'h0018: rd_data = delay_q[6*32+:32];
        REG_DELAY_BASE + 16'h001c: rd_data = delay_q[7*32+:32];
        REG_TUN_CTRL: begin
          rd_data[TUN_CTRL_PACK_LSB+:NUM_ETH] = pack_q;
          rd_data[TUN_CTRL_ETYPE_EN_BIT] = etype_en_q;
          rd_data[TUN_CTRL_UDP_EN_BIT] = udp_en_q;
        end
        default: rd_hit = 1'b0;
      endcase
    end
  end

endmodule
