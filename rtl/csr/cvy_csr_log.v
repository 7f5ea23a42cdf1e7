module cvy_csr_log (
    clk,
    rst_n,
    addr,
    rd_hit,
    rd_data,
    pop,
    time_ns,
    sta_ev_valid,
    sta_ev_accept,
    sta_ev_reason,
    sta_ev_source,
    sta_ev_state_idx,
    ing_drop_valid,
    ing_drop_reason,
    ing_drop_source,
    egr_drop_valid,
    logged,
    overflow
);

  `include "cvy_defs.vh"
  `include "cvy_regs.vh"

  // queue sizes ahead of the log
  localparam CMT_DEPTH = 4;
  localparam ING_DEPTH = 4;
  localparam EGR_COUNT_W = 2;
  localparam [EGR_COUNT_W-1:0] EGR_DEPTH = 2'd3;

  // log word: reason, source, state index, time
  localparam WORD_REASON_LSB = 0;
  localparam WORD_SOURCE_LSB = WORD_REASON_LSB + REASON_W;
  localparam WORD_STATE_LSB = WORD_SOURCE_LSB + PORT_W;
  localparam WORD_TIME_LSB = WORD_STATE_LSB + STATE_IDX_W;
  localparam CMT_W = WORD_TIME_LSB;
  localparam ING_W = WORD_STATE_LSB;
  localparam WORD_W = WORD_TIME_LSB + TIME_W;
  localparam PTR_W = $clog2(LOG_DEPTH);
  localparam COUNT_W = PTR_W + 1;
  localparam [COUNT_W-1:0] FULL_COUNT = LOG_DEPTH;

  // queues in service order, one-hot
  localparam QUEUE_CMT = 0;
  localparam QUEUE_ING = 1;
  localparam QUEUE_EGR = 2;
  localparam NUM_QUEUE = 3;

  // lost drops are summed in groups of five egress ports
  localparam GROUP_SIZE = 5;
  localparam NUM_GROUP = NUM_PORT / GROUP_SIZE;
  localparam GROUP_COUNT_W = 3;
  localparam LOST_W = 5;
  localparam CNT_W = 32;

  input wire clk;
  input wire rst_n;
  input wire [APB_ADDR_W-1:0] addr;
  output reg rd_hit;
  output reg [APB_DATA_W-1:0] rd_data;
  input wire pop;
  input wire [TIME_W-1:0] time_ns;
  input wire sta_ev_valid;
  input wire sta_ev_accept;
  input wire [REASON_W-1:0] sta_ev_reason;
  input wire [PORT_W-1:0] sta_ev_source;
  input wire [STATE_IDX_W-1:0] sta_ev_state_idx;
  input wire ing_drop_valid;
  input wire [REASON_W-1:0] ing_drop_reason;
  input wire [PORT_W-1:0] ing_drop_source;
  input wire [NUM_PORT-1:0] egr_drop_valid;
  output wire logged;
  output wire overflow;

  // drops as they arrive
  reg cmt_drop_s1;
  reg [CMT_W-1:0] cmt_word_s1;
  reg ing_drop_s1;
  reg [ING_W-1:0] ing_word_s1;
  reg [NUM_PORT-1:0] egr_drop_s1;

  // queues
  wire cmt_empty;
  wire cmt_full;
  wire [CMT_W-1:0] cmt_head;
  wire cmt_push;
  wire cmt_lost;
  wire ing_empty;
  wire ing_full;
  wire [ING_W-1:0] ing_head;
  wire ing_push;
  wire ing_lost;
  reg [EGR_COUNT_W-1:0] egr_count_q[0:NUM_PORT-1];
  wire [NUM_PORT-1:0] egr_pending;
  wire [NUM_PORT-1:0] egr_lost;

  // service order
  reg [NUM_QUEUE-1:0] last_queue_q;
  reg [NUM_PORT-1:0] egr_after_q;
  reg [NUM_QUEUE-1:0] take;
  wire cmt_ready;
  wire ing_ready;
  wire egr_ready;
  wire [NUM_PORT-1:0] egr_masked;
  wire [NUM_PORT-1:0] egr_candidates;
  wire [NUM_PORT-1:0] egr_prefix;
  wire [NUM_PORT-1:0] egr_first;
  wire [NUM_PORT-1:0] egr_grant;
  reg [PORT_W-1:0] egr_port;
  reg [WORD_TIME_LSB-1:0] take_word;

  // ring
  reg write_s2;
  reg [WORD_TIME_LSB-1:0] word_s2;
  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] rd_ptr_q;
  reg [COUNT_W-1:0] count_q;
  reg wrote_q;
  reg popped_q;
  wire was_full;
  wire replaced;
  wire [COUNT_W-1:0] count_now;
  wire [PTR_W-1:0] rd_ptr_now;
  wire log_full;
  wire log_empty;
  wire pop_take;
  wire overwrite;
  wire [WORD_W-1:0] ram_rd_data;

  // entry registers
  reg pop_load_q;
  reg pop_hit_q;
  reg entry_valid_q;
  reg [WORD_W-1:0] entry_word_q;

  // lost drops
  reg cmt_lost_s2;
  reg ing_lost_s2;
  reg [NUM_PORT-1:0] egr_lost_s2;
  reg [GROUP_COUNT_W-1:0] group_count_s2[0:NUM_GROUP-1];
  reg [GROUP_COUNT_W-1:0] group_count_s3[0:NUM_GROUP-1];
  reg [1:0] queue_lost_s3;
  reg [LOST_W-1:0] lost_s4;
  wire [CNT_W-1:0] lost_count;

  integer index;
  integer group_index;
  integer member;

  function [NUM_PORT-1:0] prefix_or;
    input [NUM_PORT-1:0] bits;
    integer span;
    integer bit_index;
    reg [NUM_PORT-1:0] acc;
    begin
      acc = bits;
      for (span = 1; span < NUM_PORT; span = span * 2) begin
        for (bit_index = NUM_PORT - 1; bit_index >= span; bit_index = bit_index - 1) begin
          acc[bit_index] = acc[bit_index] | acc[bit_index-span];
        end
      end
      prefix_or = acc;
    end
  endfunction

  // arrival
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmt_drop_s1 <= 1'b0;
      ing_drop_s1 <= 1'b0;
      egr_drop_s1 <= {NUM_PORT{1'b0}};
    end else begin
      cmt_drop_s1 <= sta_ev_valid && !sta_ev_accept;
      ing_drop_s1 <= ing_drop_valid;
      egr_drop_s1 <= egr_drop_valid;
    end
  end

  always @(posedge clk) begin
    cmt_word_s1 <= {sta_ev_state_idx, sta_ev_source, sta_ev_reason};
    ing_word_s1 <= {ing_drop_source, ing_drop_reason};
  end

  // commit and ingress queues
  assign cmt_push = cmt_drop_s1 && !cmt_full;
  assign cmt_lost = cmt_drop_s1 && cmt_full;
  assign ing_push = ing_drop_s1 && !ing_full;
  assign ing_lost = ing_drop_s1 && ing_full;

  cvy_csr_fifo #(
      .DEPTH(CMT_DEPTH),
      .WIDTH(CMT_W)
  ) u_cmt_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(cmt_push),
      .push_data(cmt_word_s1),
      .pop(take[QUEUE_CMT]),
      .head(cmt_head),
      .empty(cmt_empty),
      .full(cmt_full)
  );

  cvy_csr_fifo #(
      .DEPTH(ING_DEPTH),
      .WIDTH(ING_W)
  ) u_ing_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(ing_push),
      .push_data(ing_word_s1),
      .pop(take[QUEUE_ING]),
      .head(ing_head),
      .empty(ing_empty),
      .full(ing_full)
  );

  // egress drops carry nothing but their port, so a count per port is the queue
  genvar egress;
  generate
    for (egress = 0; egress < NUM_PORT; egress = egress + 1) begin : g_egr
      wire full;
      wire push;

      assign full = egr_count_q[egress] == EGR_DEPTH;
      assign push = egr_drop_s1[egress] && !full;
      assign egr_lost[egress] = egr_drop_s1[egress] && full;
      assign egr_pending[egress] = egr_count_q[egress] != {EGR_COUNT_W{1'b0}};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          egr_count_q[egress] <= {EGR_COUNT_W{1'b0}};
        end else begin
          egr_count_q[egress] <= egr_count_q[egress] + {{(EGR_COUNT_W - 1) {1'b0}}, push} -
              {{(EGR_COUNT_W - 1) {1'b0}}, egr_grant[egress]};
        end
      end
    end
  endgenerate

  // queues in turn after the one served last, egress ports likewise
  assign cmt_ready = !cmt_empty;
  assign ing_ready = !ing_empty;
  assign egr_ready = |egr_pending;

  always @* begin
    take = {NUM_QUEUE{1'b0}};
    if (last_queue_q[QUEUE_CMT]) begin
      if (ing_ready) begin
        take[QUEUE_ING] = 1'b1;
      end else if (egr_ready) begin
        take[QUEUE_EGR] = 1'b1;
      end else if (cmt_ready) begin
        take[QUEUE_CMT] = 1'b1;
      end
    end else if (last_queue_q[QUEUE_ING]) begin
      if (egr_ready) begin
        take[QUEUE_EGR] = 1'b1;
      end else if (cmt_ready) begin
        take[QUEUE_CMT] = 1'b1;
      end else if (ing_ready) begin
        take[QUEUE_ING] = 1'b1;
      end
    end else begin
      if (cmt_ready) begin
        take[QUEUE_CMT] = 1'b1;
      end else if (ing_ready) begin
        take[QUEUE_ING] = 1'b1;
      end else if (egr_ready) begin
        take[QUEUE_EGR] = 1'b1;
      end
    end
  end

  // lowest pending port above the last one served, else the lowest pending
  assign egr_masked = egr_pending & egr_after_q;
  assign egr_candidates = (|egr_masked) ? egr_masked : egr_pending;
  assign egr_prefix = prefix_or(egr_candidates);
  assign egr_first = egr_candidates & ~{egr_prefix[NUM_PORT-2:0], 1'b0};
  assign egr_grant = take[QUEUE_EGR] ? egr_first : {NUM_PORT{1'b0}};

  always @* begin
    egr_port = {PORT_W{1'b0}};
    for (index = 0; index < NUM_PORT; index = index + 1) begin
      if (egr_first[index]) begin
        egr_port = egr_port | index[PORT_W-1:0];
      end
    end
  end

  always @* begin
    if (take[QUEUE_CMT]) begin
      take_word = cmt_head;
    end else if (take[QUEUE_ING]) begin
      take_word = {{STATE_IDX_W{1'b0}}, ing_head};
    end else begin
      take_word = {{STATE_IDX_W{1'b0}}, egr_port, RSN_EGR_FULL};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_queue_q <= 3'd1 << QUEUE_EGR;
      egr_after_q <= {NUM_PORT{1'b0}};
      write_s2 <= 1'b0;
    end else begin
      if (|take) begin
        last_queue_q <= take;
      end
      if (take[QUEUE_EGR]) begin
        egr_after_q <= egr_prefix & ~egr_first;
      end
      write_s2 <= |take;
    end
  end

  always @(posedge clk) begin
    word_s2 <= take_word;
  end

  // ring: a write into a full log drops the oldest entry unless a pop freed it.
  // The pop decodes late in its cycle, so the count and read pointer take the
  // previous cycle's write and pop one cycle late, and the current values are
  // formed from flops at the start of the cycle.
  assign was_full = count_q == FULL_COUNT;
  assign replaced = wrote_q && was_full && !popped_q;
  assign count_now = (popped_q && !wrote_q) ? count_q - 1'b1 :
      (wrote_q && !popped_q && !was_full) ? count_q + 1'b1 : count_q;
  assign rd_ptr_now = (popped_q || replaced) ? rd_ptr_q + 1'b1 : rd_ptr_q;

  assign log_full = count_now == FULL_COUNT;
  assign log_empty = count_now == {COUNT_W{1'b0}};
  assign pop_take = pop && !log_empty;
  assign overwrite = write_s2 && log_full && !pop_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      count_q  <= {COUNT_W{1'b0}};
      wrote_q  <= 1'b0;
      popped_q <= 1'b0;
    end else begin
      if (write_s2) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      rd_ptr_q <= rd_ptr_now;
      count_q  <= count_now;
      wrote_q  <= write_s2;
      popped_q <= pop_take;
    end
  end

  // the read of the same word as the write returns the entry being replaced
  cvy_ram_tp #(
      .DEPTH(LOG_DEPTH),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk(clk),
      .rd_en(pop_take),
      .rd_addr(rd_ptr_now),
      .rd_data(ram_rd_data),
      .wr_en(write_s2),
      .wr_addr(wr_ptr_q),
      .wr_data({time_ns, word_s2})
  );

  // entry registers, loaded in the access phase of the pop
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_load_q <= 1'b0;
      pop_hit_q <= 1'b0;
      entry_valid_q <= 1'b0;
      entry_word_q <= {WORD_W{1'b0}};
    end else begin
      pop_load_q <= pop;
      pop_hit_q  <= pop_take;
      if (pop_load_q) begin
        entry_valid_q <= pop_hit_q;
        entry_word_q  <= pop_hit_q ? ram_rd_data : {WORD_W{1'b0}};
      end
    end
  end

  // events for the interrupt
  assign logged   = write_s2;
  assign overflow = overwrite || cmt_lost || ing_lost || (|egr_lost);

  // lost drops, summed over three stages
  always @* begin
    for (group_index = 0; group_index < NUM_GROUP; group_index = group_index + 1) begin
      group_count_s2[group_index] = {GROUP_COUNT_W{1'b0}};
      for (member = 0; member < GROUP_SIZE; member = member + 1) begin
        group_count_s2[group_index] = group_count_s2[group_index] +
            {{(GROUP_COUNT_W - 1) {1'b0}}, egr_lost_s2[group_index*GROUP_SIZE+member]};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmt_lost_s2 <= 1'b0;
      ing_lost_s2 <= 1'b0;
      egr_lost_s2 <= {NUM_PORT{1'b0}};
      for (group_index = 0; group_index < NUM_GROUP; group_index = group_index + 1) begin
        group_count_s3[group_index] <= {GROUP_COUNT_W{1'b0}};
      end
      queue_lost_s3 <= 2'd0;
      lost_s4 <= {LOST_W{1'b0}};
    end else begin
      cmt_lost_s2 <= cmt_lost;
      ing_lost_s2 <= ing_lost;
      egr_lost_s2 <= egr_lost;
      for (group_index = 0; group_index < NUM_GROUP; group_index = group_index + 1) begin
        group_count_s3[group_index] <= group_count_s2[group_index];
      end
      queue_lost_s3 <= {1'b0, cmt_lost_s2} + {1'b0, ing_lost_s2};
      lost_s4 <= ({2'd0, group_count_s3[0]} + {2'd0, group_count_s3[1]}) +
          ({2'd0, group_count_s3[2]} + {2'd0, group_count_s3[3]}) + {3'd0, queue_lost_s3};
    end
  end

  cvy_csr_count #(
      .INC_W(LOST_W)
  ) u_lost (
      .clk  (clk),
      .rst_n(rst_n),
      .inc  (lost_s4),
      .count(lost_count)
  );

  // read back
  always @* begin
    rd_hit  = 1'b1;
    rd_data = {APB_DATA_W{1'b0}};
    case (addr)
      REG_LOG_COUNT: rd_data[COUNT_W-1:0] = count_now;
      REG_LOG_LOST: rd_data = lost_count;
      REG_LOG_POP: rd_data = {APB_DATA_W{1'b0}};
      REG_LOG_ENTRY0: begin
        rd_data[LOG_ENTRY_VALID_BIT] = entry_valid_q;
        rd_data[LOG_ENTRY_REASON_LSB+:REASON_W] = entry_word_q[WORD_REASON_LSB+:REASON_W];
        rd_data[LOG_ENTRY_SOURCE_LSB+:PORT_W] = entry_word_q[WORD_SOURCE_LSB+:PORT_W];
        rd_data[LOG_ENTRY_STATE_IDX_LSB+:STATE_IDX_W] = entry_word_q[WORD_STATE_LSB+:STATE_IDX_W];
      end
      REG_LOG_ENTRY1: rd_data = entry_word_q[WORD_TIME_LSB+:32];
      REG_LOG_ENTRY2: rd_data = entry_word_q[WORD_TIME_LSB+32+:32];
      default: rd_hit = 1'b0;
    endcase
  end

endmodule
