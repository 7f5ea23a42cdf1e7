module cvy_csr_snap (
    clk,
    rst_n,
    init_done,
    setup,
    setup_write,
    setup_addr,
    wr_en,
    write_q,
    addr,
    wdata,
    rd_hit,
    rd_data,
    refused,
    time_step,
    sta_ev_valid,
    sta_ev_accept,
    sta_ev_reason,
    ing_drop_valid,
    ing_drop_reason,
    egr_drop_valid,
    rx_frame_valid,
    rx_frame_len,
    tx_frame_valid,
    tx_frame_len,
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

  parameter FRAME_LEN_W = 16;

  // counter memory words: frames and bytes of a port share a word
  localparam NUM_WORD = 75;
  localparam NUM_BYTE_WORD = 40;
  localparam WORD_W = 7;
  localparam FIRST_RX = 0;
  localparam FIRST_TX = 20;
  localparam FIRST_TXDROP = 40;
  localparam FIRST_DROP = 59;
  localparam FIRST_ACCEPT = 73;
  localparam FIRST_STEP = 74;

  // Pending widths: 22 increments a cycle for up to 225 cycles, and 8 bytes
  // a cycle for as long plus one saturated frame.
  localparam INC_W = 5;
  localparam PEND_W = 13;
  localparam PEND_BYTES_W = 17;

  // shadow registers: address bits 15:7 select the group, 6:2 the counter
  localparam REGION_DROP = 9'h014;
  localparam REGION_TXDROP = 9'h015;
  localparam REGION_RX_FRAMES = 9'h016;
  localparam REGION_RX_BYTES = 9'h017;
  localparam REGION_TX_FRAMES = 9'h018;
  localparam REGION_TX_BYTES = 9'h019;
  localparam INDEX_ACCEPT = 5'd16;
  localparam INDEX_STEP = 5'd17;

  localparam REGION_W = APB_ADDR_W - 7;
  localparam INDEX_W = 5;
  localparam GROUP_SIZE = 5;
  localparam NUM_GROUP = NUM_PORT / GROUP_SIZE;
  localparam GROUP_COUNT_W = 3;
  localparam [INDEX_W-1:0] LAST_REASON = {1'b0, RSN_EGR_FULL};
  localparam EGR_FULL_WORD = FIRST_DROP + LAST_REASON;
  localparam [WORD_W-1:0] WORD_DROP = FIRST_DROP;
  localparam [WORD_W-1:0] WORD_TXDROP = FIRST_TXDROP;
  localparam [WORD_W-1:0] WORD_RX = FIRST_RX;
  localparam [WORD_W-1:0] WORD_TX = FIRST_TX;

  input wire clk;
  input wire rst_n;
  input wire init_done;
  input wire setup;
  input wire setup_write;
  input wire [APB_ADDR_W-1:0] setup_addr;
  input wire wr_en;
  input wire write_q;
  input wire [APB_ADDR_W-1:0] addr;
  input wire [APB_DATA_W-1:0] wdata;
  output reg rd_hit;
  output reg [APB_DATA_W-1:0] rd_data;
  output wire refused;
  input wire time_step;
  input wire sta_ev_valid;
  input wire sta_ev_accept;
  input wire [REASON_W-1:0] sta_ev_reason;
  input wire ing_drop_valid;
  input wire [REASON_W-1:0] ing_drop_reason;
  input wire [NUM_PORT-1:0] egr_drop_valid;
  input wire [NUM_PORT-1:0] rx_frame_valid;
  input wire [NUM_PORT*FRAME_LEN_W-1:0] rx_frame_len;
  input wire [NUM_PORT-1:0] tx_frame_valid;
  input wire [NUM_PORT*FRAME_LEN_W-1:0] tx_frame_len;
  output reg csr_cnt_snap;
  output reg csr_cnt_rd_valid;
  output reg [STATE_IDX_W-1:0] csr_cnt_rd_index;
  input wire sta_cnt_swap;
  input wire sta_cnt_rd_done;
  input wire [COUNTER_W-1:0] sta_cnt_rd_accept;
  input wire [COUNTER_W-1:0] sta_cnt_rd_drop;

  // events, registered as they arrive
  reg swap_e1;
  reg step_e1;
  reg accept_e1;
  reg sta_drop_e1;
  reg [REASON_W-1:0] sta_reason_e1;
  reg ing_drop_e1;
  reg [REASON_W-1:0] ing_reason_e1;
  reg [NUM_PORT-1:0] egr_drop_e1;
  reg [NUM_PORT-1:0] rx_valid_e1;
  reg [NUM_PORT*FRAME_LEN_W-1:0] rx_len_e1;
  reg [NUM_PORT-1:0] tx_valid_e1;
  reg [NUM_PORT*FRAME_LEN_W-1:0] tx_len_e1;

  // increments per counter word
  reg [GROUP_COUNT_W-1:0] group_count_e1[0:NUM_GROUP-1];
  reg [GROUP_COUNT_W-1:0] group_count_e2[0:NUM_GROUP-1];
  reg swap_e2;
  reg [NUM_WORD*INC_W-1:0] inc_count_e2;
  reg [NUM_BYTE_WORD*FRAME_LEN_W-1:0] inc_bytes_e2;
  reg swap_e3;
  reg [NUM_WORD*INC_W-1:0] inc_count_e3;
  reg [NUM_BYTE_WORD*FRAME_LEN_W-1:0] inc_bytes_e3;
  wire [INC_W-1:0] egr_full_e2;

  // registers
  wire snap_busy;
  reg route_busy;
  reg [COUNTER_W-1:0] route_accept;
  reg [COUNTER_W-1:0] route_drop;
  wire command_refused;
  wire [REGION_W-1:0] setup_region;
  wire [INDEX_W-1:0] setup_index;
  wire [WORD_W-1:0] setup_offset;
  wire bank_init_done;
  wire unused_wdata;
  reg setup_hit;
  reg [WORD_W-1:0] setup_word;
  reg setup_half;
  wire shadow_read;
  reg read_issued_q;
  reg shadow_hit_q;
  wire [COUNTER_W-1:0] bank_data;

  integer port;
  integer group;
  integer member;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_e1 <= 1'b0;
      step_e1 <= 1'b0;
      accept_e1 <= 1'b0;
      sta_drop_e1 <= 1'b0;
      ing_drop_e1 <= 1'b0;
      egr_drop_e1 <= {NUM_PORT{1'b0}};
      rx_valid_e1 <= {NUM_PORT{1'b0}};
      tx_valid_e1 <= {NUM_PORT{1'b0}};
    end else begin
      swap_e1 <= sta_cnt_swap;
      step_e1 <= time_step;
      accept_e1 <= sta_ev_valid && sta_ev_accept;
      sta_drop_e1 <= sta_ev_valid && !sta_ev_accept;
      ing_drop_e1 <= ing_drop_valid;
      egr_drop_e1 <= egr_drop_valid;
      rx_valid_e1 <= rx_frame_valid;
      tx_valid_e1 <= tx_frame_valid;
    end
  end

  always @(posedge clk) begin
    sta_reason_e1 <= sta_ev_reason;
    ing_reason_e1 <= ing_drop_reason;
    rx_len_e1 <= rx_frame_len;
    tx_len_e1 <= tx_frame_len;
  end

  // egress-full drops: several per cycle, counted in groups of five
  always @* begin
    for (group = 0; group < NUM_GROUP; group = group + 1) begin
      group_count_e1[group] = {GROUP_COUNT_W{1'b0}};
      for (member = 0; member < GROUP_SIZE; member = member + 1) begin
        group_count_e1[group] = group_count_e1[group] +
            {{(GROUP_COUNT_W - 1) {1'b0}}, egr_drop_e1[group*GROUP_SIZE+member]};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (group = 0; group < NUM_GROUP; group = group + 1) begin
        group_count_e2[group] <= {GROUP_COUNT_W{1'b0}};
      end
    end else begin
      for (group = 0; group < NUM_GROUP; group = group + 1) begin
        group_count_e2[group] <= group_count_e1[group];
      end
    end
  end

  assign egr_full_e2 = ({2'd0, group_count_e2[0]} + {2'd0, group_count_e2[1]}) +
      ({2'd0, group_count_e2[2]} + {2'd0, group_count_e2[3]});

  // increments per word, with the swap kept level with the outcomes
  genvar reason;
  generate
    for (reason = 1; reason <= RSN_EGR_FULL; reason = reason + 1) begin : g_drop
      localparam [REASON_W-1:0] REASON_CODE = reason;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          inc_count_e2[(FIRST_DROP+reason)*INC_W+:INC_W] <= {INC_W{1'b0}};
        end else begin
          inc_count_e2[(FIRST_DROP+reason)*INC_W+:INC_W] <=
              {{(INC_W - 1) {1'b0}}, sta_drop_e1 && (sta_reason_e1 == REASON_CODE)} +
              {{(INC_W - 1) {1'b0}}, ing_drop_e1 && (ing_reason_e1 == REASON_CODE)};
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_e2 <= 1'b0;
      inc_count_e2[FIRST_DROP*INC_W+:INC_W] <= {INC_W{1'b0}};
      inc_count_e2[FIRST_ACCEPT*INC_W+:INC_W] <= {INC_W{1'b0}};
      inc_count_e2[FIRST_STEP*INC_W+:INC_W] <= {INC_W{1'b0}};
      for (port = 0; port < NUM_PORT; port = port + 1) begin
        inc_count_e2[(FIRST_RX+port)*INC_W+:INC_W] <= {INC_W{1'b0}};
        inc_count_e2[(FIRST_TX+port)*INC_W+:INC_W] <= {INC_W{1'b0}};
        inc_count_e2[(FIRST_TXDROP+port)*INC_W+:INC_W] <= {INC_W{1'b0}};
        inc_bytes_e2[(FIRST_RX+port)*FRAME_LEN_W+:FRAME_LEN_W] <= {FRAME_LEN_W{1'b0}};
        inc_bytes_e2[(FIRST_TX+port)*FRAME_LEN_W+:FRAME_LEN_W] <= {FRAME_LEN_W{1'b0}};
      end
    end else begin
      swap_e2 <= swap_e1;
      inc_count_e2[FIRST_DROP*INC_W+:INC_W] <= {INC_W{1'b0}};
      inc_count_e2[FIRST_ACCEPT*INC_W+:INC_W] <= {{(INC_W - 1) {1'b0}}, accept_e1};
      inc_count_e2[FIRST_STEP*INC_W+:INC_W] <= {{(INC_W - 1) {1'b0}}, step_e1};
      for (port = 0; port < NUM_PORT; port = port + 1) begin
        inc_count_e2[(FIRST_RX+port)*INC_W+:INC_W] <= {{(INC_W - 1) {1'b0}}, rx_valid_e1[port]};
        inc_count_e2[(FIRST_TX+port)*INC_W+:INC_W] <= {{(INC_W - 1) {1'b0}}, tx_valid_e1[port]};
        inc_count_e2[(FIRST_TXDROP+port)*INC_W+:INC_W] <= {{(INC_W - 1) {1'b0}}, egr_drop_e1[port]};
        inc_bytes_e2[(FIRST_RX+port)*FRAME_LEN_W+:FRAME_LEN_W] <=
            rx_valid_e1[port] ? rx_len_e1[port*FRAME_LEN_W+:FRAME_LEN_W] : {FRAME_LEN_W{1'b0}};
        inc_bytes_e2[(FIRST_TX+port)*FRAME_LEN_W+:FRAME_LEN_W] <=
            tx_valid_e1[port] ? tx_len_e1[port*FRAME_LEN_W+:FRAME_LEN_W] : {FRAME_LEN_W{1'b0}};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_e3 <= 1'b0;
      inc_count_e3 <= {(NUM_WORD * INC_W) {1'b0}};
      inc_bytes_e3 <= {(NUM_BYTE_WORD * FRAME_LEN_W) {1'b0}};
    end else begin
      swap_e3 <= swap_e2;
      inc_count_e3 <= inc_count_e2;
      inc_count_e3[EGR_FULL_WORD*INC_W+:INC_W] <=
          inc_count_e2[EGR_FULL_WORD*INC_W+:INC_W] + egr_full_e2;
      inc_bytes_e3 <= inc_bytes_e2;
    end
  end

  // commands
  assign command_refused = write_q && (addr == REG_CNT_SNAP || addr == REG_ROUTE_CNT_CMD) &&
      (snap_busy || route_busy || !init_done);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_cnt_snap <= 1'b0;
      csr_cnt_rd_valid <= 1'b0;
      route_busy <= 1'b0;
      route_accept <= {COUNTER_W{1'b0}};
      route_drop <= {COUNTER_W{1'b0}};
    end else begin
      csr_cnt_snap <= wr_en && (addr == REG_CNT_SNAP);
      csr_cnt_rd_valid <= wr_en && (addr == REG_ROUTE_CNT_CMD);
      if (wr_en && (addr == REG_ROUTE_CNT_CMD)) begin
        route_busy <= 1'b1;
      end else if (sta_cnt_rd_done) begin
        route_busy <= 1'b0;
      end
      if (sta_cnt_rd_done) begin
        route_accept <= sta_cnt_rd_accept;
        route_drop   <= sta_cnt_rd_drop;
      end
    end
  end

  always @(posedge clk) begin
    csr_cnt_rd_index <= wdata[STATE_IDX_W-1:0];
  end

  // Shadow reads are decoded in the setup phase from the port, so the
  // count is out of the counter memory in the first access cycle.
  assign setup_region = setup_addr[APB_ADDR_W-1:7];
  assign setup_index  = setup_addr[6:2];
  assign setup_offset = {{(WORD_W - INDEX_W) {1'b0}}, setup_index};
  assign unused_wdata = ^wdata[APB_DATA_W-1:STATE_IDX_W];

  always @* begin
    setup_hit  = 1'b0;
    setup_word = {WORD_W{1'b0}};
    setup_half = 1'b0;
    if (setup_addr[1:0] == 2'd0) begin
      case (setup_region)
        REGION_DROP: begin
          if (setup_index >= 5'd1 && setup_index <= LAST_REASON) begin
            setup_hit  = 1'b1;
            setup_word = WORD_DROP + setup_offset;
          end else if (setup_index == INDEX_ACCEPT) begin
            setup_hit  = 1'b1;
            setup_word = FIRST_ACCEPT;
          end else if (setup_index == INDEX_STEP) begin
            setup_hit  = 1'b1;
            setup_word = FIRST_STEP;
          end
        end
        REGION_TXDROP: begin
          setup_hit  = setup_index < NUM_PORT;
          setup_word = WORD_TXDROP + setup_offset;
        end
        REGION_RX_FRAMES, REGION_RX_BYTES: begin
          setup_hit  = setup_index < NUM_PORT;
          setup_word = WORD_RX + setup_offset;
          setup_half = (setup_region == REGION_RX_BYTES);
        end
        REGION_TX_FRAMES, REGION_TX_BYTES: begin
          setup_hit  = setup_index < NUM_PORT;
          setup_word = WORD_TX + setup_offset;
          setup_half = (setup_region == REGION_TX_BYTES);
        end
        default: setup_hit = 1'b0;
      endcase
    end
  end

  assign shadow_read = setup && !setup_write && setup_hit && init_done && bank_init_done && !snap_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_issued_q <= 1'b0;
      shadow_hit_q  <= 1'b0;
    end else begin
      if (setup) begin
        read_issued_q <= shadow_read;
        shadow_hit_q  <= setup_hit;
      end
    end
  end

  // a refused read returns zero and clears nothing
  assign refused = command_refused || (!write_q && shadow_hit_q && !read_issued_q);

  cvy_csr_bank #(
      .NUM_WORD(NUM_WORD),
      .NUM_BYTE_WORD(NUM_BYTE_WORD),
      .WORD_W(WORD_W),
      .INC_W(INC_W),
      .FRAME_LEN_W(FRAME_LEN_W),
      .PEND_W(PEND_W),
      .PEND_BYTES_W(PEND_BYTES_W)
  ) u_bank (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(bank_init_done),
      .snap(csr_cnt_snap),
      .swap(swap_e3),
      .snap_busy(snap_busy),
      .inc_count(inc_count_e3),
      .inc_bytes(inc_bytes_e3),
      .rd_valid(shadow_read),
      .rd_word(setup_word),
      .rd_half(setup_half),
      .rd_data(bank_data)
  );

  always @* begin
    rd_hit  = 1'b1;
    rd_data = {APB_DATA_W{1'b0}};
    if (shadow_hit_q) begin
      rd_data = read_issued_q ? bank_data : {APB_DATA_W{1'b0}};
    end else begin
      case (addr)
        REG_CNT_SNAP: rd_data = {APB_DATA_W{1'b0}};
        REG_ROUTE_CNT_CMD: rd_data = {APB_DATA_W{1'b0}};
        REG_CNT_STATUS: begin
          rd_data[CNT_STATUS_SNAP_BUSY_BIT]  = snap_busy;
          rd_data[CNT_STATUS_ROUTE_BUSY_BIT] = route_busy;
        end
        REG_ROUTE_ACCEPT: rd_data = route_accept;
        REG_ROUTE_DROP: rd_data = route_drop;
        default: rd_hit = 1'b0;
      endcase
    end
  end

endmodule
