module cvy_csr (
    clk,
    rst_n,
    rst_sync_n,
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
    irq,
    time_ns,
    time_step,
    buf_init_done,
    buf_free_count,
    lkp_init_done,
    sta_init_done,
    rel_init_done,
    egr_init_done,
    init_done,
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
    cfg_rate_burst,
    cfg_sec_mac_len,
    cfg_sec_fresh_len,
    cfg_sec_fresh_bits,
    cfg_sec_window,
    csr_tbl_valid,
    lkp_tbl_ready,
    csr_tbl_op,
    csr_tbl_target,
    csr_tbl_index,
    csr_tbl_key,
    csr_tbl_mask,
    csr_tbl_action,
    lkp_tbl_done,
    lkp_tbl_rd_valid,
    lkp_tbl_rd_key,
    lkp_tbl_rd_mask,
    lkp_tbl_rd_action,
    csr_st_valid,
    sta_st_ready,
    csr_st_op,
    csr_st_index,
    csr_st_fresh,
    csr_st_rate_time,
    sta_st_done,
    sta_st_rd_fresh,
    sta_st_rd_rate_time,
    sta_st_rd_gen,
    csr_key_valid,
    mac_key_ready,
    csr_key_index,
    csr_key_value,
    mac_key_done,
    sta_ev_valid,
    sta_ev_accept,
    sta_ev_reason,
    sta_ev_source,
    sta_ev_state_idx,
    ing_drop_valid,
    ing_drop_reason,
    ing_drop_source,
    egr_drop_valid,
    egr_sent_valid,
    eth_rx_beat,
    eth_rx_last,
    eth_rx_keep,
    eth_tx_beat,
    eth_tx_last,
    eth_tx_user,
    eth_tx_keep,
    can_rx_beat,
    can_rx_last,
    can_rx_dlc,
    can_rx_fdf,
    can_tx_beat,
    can_tx_last,
    can_tx_error,
    can_tx_dlc,
    can_tx_fdf,
    csr_cnt_snap,
    csr_cnt_rd_valid,
    csr_cnt_rd_index,
    sta_cnt_swap,
    sta_cnt_rd_done,
    sta_cnt_rd_accept,
    sta_cnt_rd_drop
);

  `include "cvy_defs.vh"
  `include "cvy_regs.vh"

  localparam FRAME_LEN_W = 16;
  localparam [STATE_IDX_W-1:0] LAST_STATE = NUM_STATE - 1;
  localparam [31:0] IRQ_BITS = (32'd1 << IRQ_DROP_LOGGED_BIT) | (32'd1 << IRQ_LOG_OVERFLOW_BIT) |
      (32'd1 << IRQ_CMD_DONE_BIT) | (32'd1 << IRQ_TIME_STEP_BIT) | (32'd1 << IRQ_KEY_DONE_BIT);

  input wire clk;
  input wire rst_n;
  output wire rst_sync_n;
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [APB_ADDR_W-1:0] apb_paddr;
  input wire [32-1:0] apb_pwdata;
  input wire [4-1:0] apb_pstrb;
  input wire [3-1:0] apb_pprot;
  output wire apb_pready;
  output reg [32-1:0] apb_prdata;
  output reg apb_pslverr;
  output reg irq;
  input wire [TIME_W-1:0] time_ns;
  input wire time_step;
  input wire buf_init_done;
  input wire [CELL_IDX_W:0] buf_free_count;
  input wire lkp_init_done;
  input wire sta_init_done;
  input wire rel_init_done;
  input wire egr_init_done;
  output reg init_done;
  output wire [15:0] cfg_tun_etype;
  output wire [15:0] cfg_tun_udp_port;
  output wire cfg_tun_etype_en;
  output wire cfg_tun_udp_en;
  output wire [NUM_ETH-1:0] cfg_pack_en;
  output wire [31:0] cfg_flush_ns;
  output wire [NUM_ETH*4-1:0] cfg_port_speed;
  output wire [NUM_ETH-1:0] cfg_tpl_udp;
  output wire [NUM_ETH-1:0] cfg_tpl_vlan_en;
  output wire [NUM_ETH*ETH_CLASS_W-1:0] cfg_tpl_class;
  output wire [NUM_ETH*48-1:0] cfg_tpl_dmac;
  output wire [NUM_ETH*48-1:0] cfg_tpl_smac;
  output wire [NUM_ETH*VID_W-1:0] cfg_tpl_vid;
  output wire [NUM_ETH*PCP_W-1:0] cfg_tpl_pcp;
  output wire [NUM_ETH*32-1:0] cfg_tpl_ip_src;
  output wire [NUM_ETH*32-1:0] cfg_tpl_ip_dst;
  output wire [NUM_ETH*16-1:0] cfg_tpl_udp_src;
  output wire [NUM_ETH*8-1:0] cfg_tpl_ttl;
  output wire [NUM_ETH*8-1:0] cfg_tpl_tos;
  output wire [DELAY_CLASSES*32-1:0] cfg_delay_ns;
  output wire [NUM_PROF*RATE_MODE_W-1:0] cfg_rate_mode;
  output wire [NUM_PROF*RATE_COST_W-1:0] cfg_rate_cost;
  output wire [NUM_PROF*RATE_BURST_W-1:0] cfg_rate_burst;
  output wire [NUM_PROF*MAC_LEN_W-1:0] cfg_sec_mac_len;
  output wire [NUM_PROF*FRESH_LEN_W-1:0] cfg_sec_fresh_len;
  output wire [NUM_PROF*FRESH_BITS_W-1:0] cfg_sec_fresh_bits;
  output wire [NUM_PROF*WINDOW_W-1:0] cfg_sec_window;
  output wire csr_tbl_valid;
  input wire lkp_tbl_ready;
  output wire [TBL_OP_W-1:0] csr_tbl_op;
  output wire [TBL_TGT_W-1:0] csr_tbl_target;
  output wire [TBL_IDX_W-1:0] csr_tbl_index;
  output wire [KEY_W-1:0] csr_tbl_key;
  output wire [KEY_W-1:0] csr_tbl_mask;
  output wire [ACT_W-1:0] csr_tbl_action;
  input wire lkp_tbl_done;
  input wire lkp_tbl_rd_valid;
  input wire [KEY_W-1:0] lkp_tbl_rd_key;
  input wire [KEY_W-1:0] lkp_tbl_rd_mask;
  input wire [ACT_W-1:0] lkp_tbl_rd_action;
  output wire csr_st_valid;
  input wire sta_st_ready;
  output wire [ST_OP_W-1:0] csr_st_op;
  output wire [STATE_IDX_W-1:0] csr_st_index;
  output wire [FRESH_W-1:0] csr_st_fresh;
  output wire [RATE_TIME_W-1:0] csr_st_rate_time;
  input wire sta_st_done;
  input wire [FRESH_W-1:0] sta_st_rd_fresh;
  input wire [RATE_TIME_W-1:0] sta_st_rd_rate_time;
  input wire [GEN_W-1:0] sta_st_rd_gen;
  output wire csr_key_valid;
  input wire mac_key_ready;
  output wire [KEY_IDX_W-1:0] csr_key_index;
  output wire [KEY_VALUE_W-1:0] csr_key_value;
  input wire mac_key_done;
  input wire sta_ev_valid;
  input wire sta_ev_accept;
  input wire [REASON_W-1:0] sta_ev_reason;
  input wire [PORT_W-1:0] sta_ev_source;
  input wire [STATE_IDX_W-1:0] sta_ev_state_idx;
  input wire ing_drop_valid;
  input wire [REASON_W-1:0] ing_drop_reason;
  input wire [PORT_W-1:0] ing_drop_source;
  input wire [NUM_PORT-1:0] egr_drop_valid;
  input wire [NUM_PORT-1:0] egr_sent_valid;
  input wire [NUM_ETH-1:0] eth_rx_beat;
  input wire [NUM_ETH-1:0] eth_rx_last;
  input wire [NUM_ETH*KEEP_W-1:0] eth_rx_keep;
  input wire [NUM_ETH-1:0] eth_tx_beat;
  input wire [NUM_ETH-1:0] eth_tx_last;
  input wire [NUM_ETH-1:0] eth_tx_user;
  input wire [NUM_ETH*KEEP_W-1:0] eth_tx_keep;
  input wire [NUM_CAN-1:0] can_rx_beat;
  input wire [NUM_CAN-1:0] can_rx_last;
  input wire [NUM_CAN*DLC_W-1:0] can_rx_dlc;
  input wire [NUM_CAN-1:0] can_rx_fdf;
  input wire [NUM_CAN-1:0] can_tx_beat;
  input wire [NUM_CAN-1:0] can_tx_last;
  input wire [NUM_CAN-1:0] can_tx_error;
  input wire [NUM_CAN*DLC_W-1:0] can_tx_dlc;
  input wire [NUM_CAN-1:0] can_tx_fdf;
  output wire csr_cnt_snap;
  output wire csr_cnt_rd_valid;
  output wire [STATE_IDX_W-1:0] csr_cnt_rd_index;
  input wire sta_cnt_swap;
  input wire sta_cnt_rd_done;
  input wire [COUNTER_W-1:0] sta_cnt_rd_accept;
  input wire [COUNTER_W-1:0] sta_cnt_rd_drop;

  // reset release
  wire local_rst_n;
  wire released;

  // setup phase, registered
  reg access_q;
  reg respond_q;
  reg write_q;
  reg [APB_ADDR_W-1:0] addr_q;
  reg [APB_DATA_W-1:0] wdata_q;
  reg [APB_DATA_W/8-1:0] strb_q;

  wire setup;
  wire [31:0] new_st_cmd;
  wire [STATE_IDX_W-1:0] new_st_index;
  wire index_over;
  wire unused_st_cmd_bits;
  wire wr_en;
  wire cmd_addr;
  wire cmd_refused;
  wire key_refused;
  wire refused;
  reg [APB_DATA_W-1:0] rd_data;
  reg rd_hit;
  reg [31:0] irq_status_q;
  reg [31:0] irq_enable_q;
  wire [31:0] new_word;
  wire [31:0] irq_set;
  wire [31:0] irq_clear;
  wire [31:0] written_ones;

  wire cfg_hit;
  wire [APB_DATA_W-1:0] cfg_data;
  wire cmd_hit;
  wire [APB_DATA_W-1:0] cmd_data;
  wire sec_hit;
  wire [APB_DATA_W-1:0] sec_data;
  wire cnt_hit;
  wire [APB_DATA_W-1:0] cnt_data;
  wire log_hit;
  wire [APB_DATA_W-1:0] log_data;
  wire snap_hit;
  wire [APB_DATA_W-1:0] snap_data;
  wire snap_refused;
  wire [NUM_PORT-1:0] rx_frame_valid;
  wire [NUM_PORT*FRAME_LEN_W-1:0] rx_frame_len;
  wire [NUM_PORT-1:0] tx_frame_valid;
  wire [NUM_PORT*FRAME_LEN_W-1:0] tx_frame_len;
  wire log_pop;
  wire log_logged;
  wire log_overflow;
  wire unused_inputs;
  wire tbl_busy;
  wire st_busy;
  wire key_busy;
  wire cmd_valid;
  wire cmd_done;
  wire key_done;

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

  assign unused_inputs = ^{apb_pprot, egr_sent_valid};

  // The one synchronizer of the block. Every other unit takes its reset from
  // rst_sync_n, so all of them leave reset in the same cycle.
  cvy_sync_reset u_sync_reset (
      .clk(clk),
      .rst_n_in(rst_n),
      .rst_n_out(rst_sync_n),
      .rst_n_local(local_rst_n),
      .released(released)
  );

  // apb: the setup phase is registered, the register is read and written in
  // the first access cycle and the answer is given in the second
  assign setup = apb_psel && !apb_penable;

  // The transfer pipeline has no reset, so a transfer in reset is still
  // answered on time and the master is not held.
  always @(posedge clk) begin
    access_q  <= setup;
    respond_q <= access_q;
    if (setup) begin
      write_q <= apb_pwrite;
      addr_q  <= apb_paddr;
      wdata_q <= apb_pwdata;
      strb_q  <= apb_pstrb;
    end
  end

  // state index past the last state, after the byte lanes of ST_CMD merge
  assign new_st_cmd = merge(
      {
        {(32 - ST_CMD_INDEX_LSB - STATE_IDX_W) {1'b0}}, csr_st_index, {ST_CMD_INDEX_LSB{1'b0}}
      },
      wdata_q,
      strb_q
  );
  assign new_st_index = new_st_cmd[ST_CMD_INDEX_LSB+:STATE_IDX_W];
  assign unused_st_cmd_bits = ^{new_st_cmd[31:ST_CMD_INDEX_LSB+STATE_IDX_W],
                                new_st_cmd[ST_CMD_INDEX_LSB-1:0]};
  assign index_over = (addr_q == REG_ST_CMD && new_st_index > LAST_STATE) ||
      (addr_q == REG_ROUTE_CNT_CMD && wdata_q[STATE_IDX_W-1:0] > LAST_STATE);

  assign apb_pready = respond_q;
  assign cmd_addr = addr_q == REG_TBL_CMD || addr_q == REG_ST_CMD;
  assign cmd_refused = cmd_addr && (tbl_busy || st_busy || !init_done);
  assign key_refused = addr_q == REG_KEY_CMD && (key_busy || !init_done);
  assign refused = (write_q && (cmd_refused || key_refused || index_over)) || snap_refused;

  // An access cycle in reset writes nothing and is answered with pslverr and
  // zero. Every decode below is exact, so an unmapped write reaches no register.
  assign wr_en = access_q && released && write_q && !refused;

  // The pop stays in the setup phase, decoded from the port, because the
  // drop log orders it against entries written in the same cycle.
  assign log_pop = setup && apb_pwrite && apb_paddr == REG_LOG_POP;

  always @(posedge clk) begin
    if (access_q) begin
      // every block reads zero where it has no register, so the hit only
      // decides pslverr and stays off the data path
      apb_prdata  <= (write_q || !released) ? {APB_DATA_W{1'b0}} : rd_data;
      apb_pslverr <= !released || !rd_hit || refused;
    end else begin
      apb_prdata  <= {APB_DATA_W{1'b0}};
      apb_pslverr <= 1'b0;
    end
  end

  // status and interrupt
  always @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      init_done <= 1'b0;
    end else begin
      init_done <= buf_init_done && lkp_init_done && sta_init_done && rel_init_done && egr_init_done;
    end
  end

  assign new_word = merge(rd_data, wdata_q, strb_q);

  // an event in the cycle of a clearing write keeps its bit set
  assign irq_set = ({31'd0, log_logged} << IRQ_DROP_LOGGED_BIT) |
      ({31'd0, log_overflow} << IRQ_LOG_OVERFLOW_BIT) | ({31'd0, cmd_done} << IRQ_CMD_DONE_BIT) |
      ({31'd0, time_step} << IRQ_TIME_STEP_BIT) | ({31'd0, key_done} << IRQ_KEY_DONE_BIT);
  assign written_ones = merge(32'd0, wdata_q, strb_q);
  assign irq_clear = (wr_en && addr_q == REG_IRQ_STATUS) ? written_ones : 32'd0;

  always @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      irq_status_q <= 32'd0;
      irq_enable_q <= 32'd0;
      irq <= 1'b0;
    end else begin
      irq_status_q <= ((irq_status_q & ~irq_clear) | irq_set) & IRQ_BITS;
      if (wr_en && addr_q == REG_IRQ_ENABLE) begin
        irq_enable_q <= new_word & IRQ_BITS;
      end
      irq <= |(irq_status_q & irq_enable_q);
    end
  end

  // read mux
  always @* begin
    rd_hit  = 1'b1;
    rd_data = {APB_DATA_W{1'b0}};
    case (addr_q)
      REG_ID: rd_data = ID_VALUE;
      REG_VERSION: rd_data = VERSION_VALUE;
      REG_STATUS: begin
        rd_data[STATUS_INIT_DONE_BIT] = init_done;
        rd_data[STATUS_CMD_BUSY_BIT]  = tbl_busy || !init_done;
        rd_data[STATUS_CMD_VALID_BIT] = cmd_valid;
        rd_data[STATUS_ST_BUSY_BIT]   = st_busy || !init_done;
        rd_data[STATUS_KEY_BUSY_BIT]  = key_busy;
      end
      REG_FREE_CELLS: rd_data[CELL_IDX_W:0] = buf_free_count;
      REG_IRQ_STATUS: rd_data = irq_status_q;
      REG_IRQ_ENABLE: rd_data = irq_enable_q;
      default: begin
        rd_hit  = cfg_hit || cmd_hit || sec_hit || cnt_hit || log_hit || snap_hit;
        rd_data = cfg_data | cmd_data | sec_data | cnt_data | log_data | snap_data;
      end
    endcase
  end

  cvy_csr_cfg u_cfg (
      .clk(clk),
      .rst_n(local_rst_n),
      .wr_en(wr_en),
      .addr(addr_q),
      .wdata(wdata_q),
      .strb(strb_q),
      .rd_hit(cfg_hit),
      .rd_data(cfg_data),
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
      .cfg_rate_burst(cfg_rate_burst)
  );

  cvy_csr_cmd u_cmd (
      .clk(clk),
      .rst_n(local_rst_n),
      .wr_en(wr_en),
      .addr(addr_q),
      .wdata(wdata_q),
      .strb(strb_q),
      .rd_hit(cmd_hit),
      .rd_data(cmd_data),
      .tbl_busy(tbl_busy),
      .st_busy(st_busy),
      .cmd_valid(cmd_valid),
      .cmd_done(cmd_done),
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
      .sta_st_rd_gen(sta_st_rd_gen)
  );

  cvy_csr_sec u_sec (
      .clk(clk),
      .rst_n(local_rst_n),
      .wr_en(wr_en),
      .addr(addr_q),
      .wdata(wdata_q),
      .strb(strb_q),
      .rd_hit(sec_hit),
      .rd_data(sec_data),
      .key_busy(key_busy),
      .key_done(key_done),
      .cfg_sec_mac_len(cfg_sec_mac_len),
      .cfg_sec_fresh_len(cfg_sec_fresh_len),
      .cfg_sec_fresh_bits(cfg_sec_fresh_bits),
      .cfg_sec_window(cfg_sec_window),
      .csr_key_valid(csr_key_valid),
      .mac_key_ready(mac_key_ready),
      .csr_key_index(csr_key_index),
      .csr_key_value(csr_key_value),
      .mac_key_done(mac_key_done)
  );

  cvy_csr_cnt u_cnt (
      .clk(clk),
      .rst_n(local_rst_n),
      .addr(addr_q),
      .rd_hit(cnt_hit),
      .rd_data(cnt_data),
      .sta_ev_valid(sta_ev_valid),
      .sta_ev_accept(sta_ev_accept),
      .sta_ev_reason(sta_ev_reason),
      .ing_drop_valid(ing_drop_valid),
      .ing_drop_reason(ing_drop_reason),
      .egr_drop_valid(egr_drop_valid)
  );

  // frames seen whole on the ports, CAN buses first
  genvar port;
  generate
    for (port = 0; port < NUM_PORT; port = port + 1) begin : g_port
      if (port < NUM_CAN) begin : g_can
        cvy_csr_port #(
            .CAN(1),
            .FRAME_LEN_W(FRAME_LEN_W)
        ) u_rx (
            .clk(clk),
            .rst_n(local_rst_n),
            .beat(can_rx_beat[port]),
            .last(can_rx_last[port]),
            .error(1'b0),
            .keep({KEEP_W{1'b0}}),
            .dlc(can_rx_dlc[port*DLC_W+:DLC_W]),
            .fdf(can_rx_fdf[port]),
            .frame_valid(rx_frame_valid[port]),
            .frame_len(rx_frame_len[port*FRAME_LEN_W+:FRAME_LEN_W])
        );

        cvy_csr_port #(
            .CAN(1),
            .FRAME_LEN_W(FRAME_LEN_W)
        ) u_tx (
            .clk(clk),
            .rst_n(local_rst_n),
            .beat(can_tx_beat[port]),
            .last(can_tx_last[port]),
            .error(can_tx_error[port]),
            .keep({KEEP_W{1'b0}}),
            .dlc(can_tx_dlc[port*DLC_W+:DLC_W]),
            .fdf(can_tx_fdf[port]),
            .frame_valid(tx_frame_valid[port]),
            .frame_len(tx_frame_len[port*FRAME_LEN_W+:FRAME_LEN_W])
        );
      end else begin : g_eth
        localparam ETH = port - NUM_CAN;

        cvy_csr_port #(
            .FRAME_LEN_W(FRAME_LEN_W)
        ) u_rx (
            .clk(clk),
            .rst_n(local_rst_n),
            .beat(eth_rx_beat[ETH]),
            .last(eth_rx_last[ETH]),
            .error(1'b0),
            .keep(eth_rx_keep[ETH*KEEP_W+:KEEP_W]),
            .dlc({DLC_W{1'b0}}),
            .fdf(1'b0),
            .frame_valid(rx_frame_valid[port]),
            .frame_len(rx_frame_len[port*FRAME_LEN_W+:FRAME_LEN_W])
        );

        cvy_csr_port #(
            .FRAME_LEN_W(FRAME_LEN_W)
        ) u_tx (
            .clk(clk),
            .rst_n(local_rst_n),
            .beat(eth_tx_beat[ETH]),
            .last(eth_tx_last[ETH]),
            .error(eth_tx_user[ETH]),
            .keep(eth_tx_keep[ETH*KEEP_W+:KEEP_W]),
            .dlc({DLC_W{1'b0}}),
            .fdf(1'b0),
            .frame_valid(tx_frame_valid[port]),
            .frame_len(tx_frame_len[port*FRAME_LEN_W+:FRAME_LEN_W])
        );
      end
    end
  endgenerate

  cvy_csr_snap #(
      .FRAME_LEN_W(FRAME_LEN_W)
  ) u_snap (
      .clk(clk),
      .rst_n(local_rst_n),
      .init_done(init_done),
      .setup(setup),
      .setup_write(apb_pwrite),
      .setup_addr(apb_paddr),
      .wr_en(wr_en),
      .write_q(write_q),
      .addr(addr_q),
      .wdata(wdata_q),
      .rd_hit(snap_hit),
      .rd_data(snap_data),
      .refused(snap_refused),
      .time_step(time_step),
      .sta_ev_valid(sta_ev_valid),
      .sta_ev_accept(sta_ev_accept),
      .sta_ev_reason(sta_ev_reason),
      .ing_drop_valid(ing_drop_valid),
      .ing_drop_reason(ing_drop_reason),
      .egr_drop_valid(egr_drop_valid),
      .rx_frame_valid(rx_frame_valid),
      .rx_frame_len(rx_frame_len),
      .tx_frame_valid(tx_frame_valid),
      .tx_frame_len(tx_frame_len),
      .csr_cnt_snap(csr_cnt_snap),
      .csr_cnt_rd_valid(csr_cnt_rd_valid),
      .csr_cnt_rd_index(csr_cnt_rd_index),
      .sta_cnt_swap(sta_cnt_swap),
      .sta_cnt_rd_done(sta_cnt_rd_done),
      .sta_cnt_rd_accept(sta_cnt_rd_accept),
      .sta_cnt_rd_drop(sta_cnt_rd_drop)
  );

  cvy_csr_log u_log (
      .clk(clk),
      .rst_n(local_rst_n),
      .addr(addr_q),
      .rd_hit(log_hit),
      .rd_data(log_data),
      .pop(log_pop),
      .time_ns(time_ns),
      .sta_ev_valid(sta_ev_valid),
      .sta_ev_accept(sta_ev_accept),
      .sta_ev_reason(sta_ev_reason),
      .sta_ev_source(sta_ev_source),
      .sta_ev_state_idx(sta_ev_state_idx),
      .ing_drop_valid(ing_drop_valid),
      .ing_drop_reason(ing_drop_reason),
      .ing_drop_source(ing_drop_source),
      .egr_drop_valid(egr_drop_valid),
      .logged(log_logged),
      .overflow(log_overflow)
  );

endmodule
