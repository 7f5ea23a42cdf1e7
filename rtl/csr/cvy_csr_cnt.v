module cvy_csr_cnt (
    clk,
    rst_n,
    addr,
    rd_hit,
    rd_data,
    sta_ev_valid,
    sta_ev_accept,
    sta_ev_reason,
    ing_drop_valid,
    ing_drop_reason,
    egr_drop_valid
);

  `include "cvy_defs.vh"
  `include "cvy_regs.vh"

  localparam CNT_W = 32;
  localparam NUM_REASON = 16;
  localparam FIRST_REASON = 1;
  localparam LAST_REASON = RSN_EGR_FULL;
  localparam INC_W = 5;
  localparam [APB_ADDR_W-1:0] DROP_END = REG_DROP_CNT_BASE + 4 * NUM_REASON;
  localparam [APB_ADDR_W-1:0] TXDROP_END = REG_TXDROP_CNT_BASE + 4 * NUM_PORT;

  input wire clk;
  input wire rst_n;
  input wire [APB_ADDR_W-1:0] addr;
  output reg rd_hit;
  output reg [APB_DATA_W-1:0] rd_data;
  input wire sta_ev_valid;
  input wire sta_ev_accept;
  input wire [REASON_W-1:0] sta_ev_reason;
  input wire ing_drop_valid;
  input wire [REASON_W-1:0] ing_drop_reason;
  input wire [NUM_PORT-1:0] egr_drop_valid;

  localparam GROUP_SIZE = 5;
  localparam NUM_GROUP = NUM_PORT / GROUP_SIZE;
  localparam GROUP_COUNT_W = 3;

  // events, registered as they arrive
  reg sta_drop_s1;
  reg accept_s1;
  reg [REASON_W-1:0] sta_reason_s1;
  reg ing_drop_s1;
  reg [REASON_W-1:0] ing_reason_s1;
  reg [NUM_PORT-1:0] egr_drop_s1;

  // increments
  reg [GROUP_COUNT_W-1:0] group_count_s1[0:NUM_GROUP-1];
  reg [GROUP_COUNT_W-1:0] group_count_s2[0:NUM_GROUP-1];
  reg [1:0] drop_inc_s2[FIRST_REASON:LAST_REASON];
  reg [INC_W-1:0] egr_full_inc_s3;
  reg [NUM_PORT-1:0] txdrop_inc_s2;
  reg accept_inc_s2;

  // counters
  wire [CNT_W-1:0] drop_count[FIRST_REASON:LAST_REASON];
  wire [CNT_W-1:0] txdrop_count[0:NUM_PORT-1];
  wire [CNT_W-1:0] accept_count;

  wire [REASON_W-1:0] drop_reason;
  wire [PORT_W-1:0] txdrop_port;
  reg [CNT_W-1:0] drop_word;
  reg [CNT_W-1:0] txdrop_word;
  integer read_index;
  integer group_index;
  integer member;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sta_drop_s1 <= 1'b0;
      accept_s1   <= 1'b0;
      ing_drop_s1 <= 1'b0;
      egr_drop_s1 <= {NUM_PORT{1'b0}};
    end else begin
      sta_drop_s1 <= sta_ev_valid && !sta_ev_accept;
      accept_s1   <= sta_ev_valid && sta_ev_accept;
      ing_drop_s1 <= ing_drop_valid;
      egr_drop_s1 <= egr_drop_valid;
    end
  end

  always @(posedge clk) begin
    sta_reason_s1 <= sta_ev_reason;
    ing_reason_s1 <= ing_drop_reason;
  end

  // egress drops: several per cycle, counted in groups of five
  always @* begin
    for (group_index = 0; group_index < NUM_GROUP; group_index = group_index + 1) begin
      group_count_s1[group_index] = {GROUP_COUNT_W{1'b0}};
      for (member = 0; member < GROUP_SIZE; member = member + 1) begin
        group_count_s1[group_index] = group_count_s1[group_index] +
            {{(GROUP_COUNT_W - 1) {1'b0}}, egr_drop_s1[group_index*GROUP_SIZE+member]};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (group_index = 0; group_index < NUM_GROUP; group_index = group_index + 1) begin
        group_count_s2[group_index] <= {GROUP_COUNT_W{1'b0}};
      end
      egr_full_inc_s3 <= {INC_W{1'b0}};
    end else begin
      for (group_index = 0; group_index < NUM_GROUP; group_index = group_index + 1) begin
        group_count_s2[group_index] <= group_count_s1[group_index];
      end
      egr_full_inc_s3 <= ({2'd0, group_count_s2[0]} + {2'd0, group_count_s2[1]}) +
          ({2'd0, group_count_s2[2]} + {2'd0, group_count_s2[3]}) +
          {3'd0, drop_inc_s2[RSN_EGR_FULL]};
    end
  end

  // drops by reason
  genvar reason;
  generate
    for (reason = FIRST_REASON; reason <= LAST_REASON; reason = reason + 1) begin : g_drop
      localparam [REASON_W-1:0] REASON_CODE = reason;
      wire sta_hit;
      wire ing_hit;
      wire [INC_W-1:0] increment;

      assign sta_hit = sta_drop_s1 && sta_reason_s1 == REASON_CODE;
      assign ing_hit = ing_drop_s1 && ing_reason_s1 == REASON_CODE;

      if (reason == RSN_EGR_FULL) begin : g_egr_full
        assign increment = egr_full_inc_s3;
      end else begin : g_other
        assign increment = {{(INC_W - 2) {1'b0}}, drop_inc_s2[reason]};
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          drop_inc_s2[reason] <= 2'd0;
        end else begin
          drop_inc_s2[reason] <= {1'b0, sta_hit} + {1'b0, ing_hit};
        end
      end

      cvy_csr_count #(
          .INC_W(INC_W)
      ) u_count (
          .clk  (clk),
          .rst_n(rst_n),
          .inc  (increment),
          .count(drop_count[reason])
      );
    end
  endgenerate

  // transmit drops by egress
  genvar egress;
  generate
    for (egress = 0; egress < NUM_PORT; egress = egress + 1) begin : g_txdrop
      cvy_csr_count u_count (
          .clk  (clk),
          .rst_n(rst_n),
          .inc  (txdrop_inc_s2[egress]),
          .count(txdrop_count[egress])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txdrop_inc_s2 <= {NUM_PORT{1'b0}};
      accept_inc_s2 <= 1'b0;
    end else begin
      txdrop_inc_s2 <= egr_drop_s1;
      accept_inc_s2 <= accept_s1;
    end
  end

  cvy_csr_count u_accept (
      .clk  (clk),
      .rst_n(rst_n),
      .inc  (accept_inc_s2),
      .count(accept_count)
  );

  // read back
  assign drop_reason = addr[2+:REASON_W] - REG_DROP_CNT_BASE[2+:REASON_W];
  assign txdrop_port = addr[2+:PORT_W] - REG_TXDROP_CNT_BASE[2+:PORT_W];

  always @* begin
    drop_word = {CNT_W{1'b0}};
    for (read_index = FIRST_REASON; read_index <= LAST_REASON; read_index = read_index + 1) begin
      if ({{(32 - REASON_W) {1'b0}}, drop_reason} == read_index) begin
        drop_word = drop_count[read_index];
      end
    end
    txdrop_word = {CNT_W{1'b0}};
    for (read_index = 0; read_index < NUM_PORT; read_index = read_index + 1) begin
      if ({{(32 - PORT_W) {1'b0}}, txdrop_port} == read_index) begin
        txdrop_word = txdrop_count[read_index];
      end
    end
  end

  always @* begin
    rd_hit  = 1'b0;
    rd_data = {APB_DATA_W{1'b0}};
    if (addr[1:0] == 2'd0) begin
      if (addr >= REG_DROP_CNT_BASE && addr < DROP_END) begin
        if (drop_reason >= FIRST_REASON && drop_reason <= LAST_REASON) begin
          rd_hit  = 1'b1;
          rd_data = drop_word;
        end
      end else if (addr >= REG_TXDROP_CNT_BASE && addr < TXDROP_END) begin
        rd_hit  = 1'b1;
        rd_data = txdrop_word;
      end else if (addr == REG_ACCEPT_CNT) begin
        rd_hit  = 1'b1;
        rd_data = accept_count;
      end
    end
  end

endmodule
