module cvy_egr_eth_queue (
    clk,
    rst_n,
    enq_valid,
    enq_class,
    enq_handle,
    enq_len,
    enq_vlan_op,
    enq_vid,
    enq_pcp,
    enq_drop,
    tok_valid,
    tok_class,
    tok_room,
    job_valid,
    job_ready,
    job_tunnel,
    job_handle,
    job_len,
    job_vlan_op,
    job_vid,
    job_pcp,
    job_started
);

  `include "cvy_defs.vh"

  localparam SLOT_W = $clog2(ETHQ_DEPTH);
  localparam CNT_W = SLOT_W + 1;
  localparam SLOT_DATA_W = CELL_IDX_W + LEN_W + VLAN_OP_W + VID_W + PCP_W;
  localparam [CNT_W-1:0] DEPTH_CNT = ETHQ_DEPTH;
  localparam [CNT_W-1:0] COUNT_TWO = 2;
  localparam [SLOT_W-1:0] TAIL_TWO = 2;

  input wire clk;
  input wire rst_n;
  input wire enq_valid;
  input wire [ETH_CLASS_W-1:0] enq_class;
  input wire [CELL_IDX_W-1:0] enq_handle;
  input wire [LEN_W-1:0] enq_len;
  input wire [VLAN_OP_W-1:0] enq_vlan_op;
  input wire [VID_W-1:0] enq_vid;
  input wire [PCP_W-1:0] enq_pcp;
  output wire enq_drop;
  input wire tok_valid;
  input wire [ETH_CLASS_W-1:0] tok_class;
  output wire tok_room;
  output reg job_valid;
  input wire job_ready;
  output reg job_tunnel;
  output wire [CELL_IDX_W-1:0] job_handle;
  output wire [LEN_W-1:0] job_len;
  output wire [VLAN_OP_W-1:0] job_vlan_op;
  output wire [VID_W-1:0] job_vid;
  output wire [PCP_W-1:0] job_pcp;
  input wire job_started;

  reg [CNT_W-1:0] count[0:NUM_CLASS-1];
  reg [SLOT_W-1:0] head[0:NUM_CLASS-1];
  reg [SLOT_W-1:0] tail[0:NUM_CLASS-1];
  reg [ETHQ_DEPTH-1:0] tunnel_flag[0:NUM_CLASS-1];
  reg read_s1;
  reg tunnel_s1;
  reg job_ahead;
  reg [SLOT_DATA_W-1:0] job_entry;

  reg [ETH_CLASS_W-1:0] pop_class;
  reg any_ready;

  wire enq_ok;
  wire same_class;
  wire tok_ok;
  wire [SLOT_W-1:0] tok_slot;
  wire pop_s0;
  reg [NUM_CLASS-1:0] enq_hit;
  reg [NUM_CLASS-1:0] pop_hit;
  reg [CNT_W-1:0] count_next[0:NUM_CLASS-1];
  reg [SLOT_W-1:0] tail_next[0:NUM_CLASS-1];
  reg [CNT_W-1:0] count_none[0:NUM_CLASS-1];
  reg [CNT_W-1:0] count_pop[0:NUM_CLASS-1];
  reg [CNT_W-1:0] count_tok[0:NUM_CLASS-1];
  reg [NUM_CLASS-1:0] tok_take;
  wire [SLOT_DATA_W-1:0] ram_rd_data;
  integer c;

  // admission
  assign enq_ok = enq_valid && (count[enq_class] != DEPTH_CNT);
  assign enq_drop = enq_valid && !enq_ok;
  assign same_class = enq_ok && (enq_class == tok_class);
  assign tok_room = same_class ? (count[tok_class] < (DEPTH_CNT - 1'b1)) :
      (count[tok_class] != DEPTH_CNT);
  assign tok_ok = tok_valid && tok_room;
  assign tok_slot = tail[tok_class] + {{(SLOT_W - 1) {1'b0}}, same_class};

  // strict priority, class 3 first
  always @* begin
    pop_class = {ETH_CLASS_W{1'b0}};
    any_ready = 1'b0;
    for (c = 0; c < NUM_CLASS; c = c + 1) begin
      if (count[c] != {CNT_W{1'b0}}) begin
        pop_class = c[ETH_CLASS_W-1:0];
        any_ready = 1'b1;
      end
    end
  end

  // The class is chosen only once the frame of the job before has started.
  // A frame then waits for at most the frame being sent and one job ahead of
  // it, and a stalled port keeps its frames in the class queues.
  assign pop_s0 = any_ready && !job_ahead;

  // per class, so that no count is selected by a class on the way
  always @* begin
    for (c = 0; c < NUM_CLASS; c = c + 1) begin
      enq_hit[c] = enq_valid && (enq_class == c[ETH_CLASS_W-1:0]) && (count[c] != DEPTH_CNT);
      tok_take[c] = tok_valid && (tok_class == c[ETH_CLASS_W-1:0]) &&
          (enq_hit[c] ? (count[c] < (DEPTH_CNT - 1'b1)) : (count[c] != DEPTH_CNT));
      pop_hit[c] = pop_s0 && (pop_class == c[ETH_CLASS_W-1:0]);
    end
  end

  // The sums are formed from the flops and picked last by the packer's token
  // and the pop, which arrive late.
  always @* begin
    for (c = 0; c < NUM_CLASS; c = c + 1) begin
      count_none[c] = enq_hit[c] ? count[c] + 1'b1 : count[c];
      count_pop[c]  = enq_hit[c] ? count[c] : count[c] - 1'b1;
      count_tok[c]  = enq_hit[c] ? count[c] + COUNT_TWO : count[c] + 1'b1;
      if (tok_take[c]) begin
        count_next[c] = pop_hit[c] ? count_none[c] : count_tok[c];
        tail_next[c]  = enq_hit[c] ? tail[c] + TAIL_TWO : tail[c] + 1'b1;
      end else begin
        count_next[c] = pop_hit[c] ? count_pop[c] : count_none[c];
        tail_next[c]  = enq_hit[c] ? tail[c] + 1'b1 : tail[c];
      end
    end
  end

  cvy_ram_tp #(
      .DEPTH(NUM_CLASS * ETHQ_DEPTH),
      .WIDTH(SLOT_DATA_W)
  ) u_ram (
      .clk(clk),
      .rd_en(pop_s0),
      .rd_addr({pop_class, head[pop_class]}),
      .rd_data(ram_rd_data),
      .wr_en(enq_ok),
      .wr_addr({enq_class, tail[enq_class]}),
      .wr_data({enq_pcp, enq_vid, enq_vlan_op, enq_len, enq_handle})
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < NUM_CLASS; c = c + 1) begin
        count[c] <= {CNT_W{1'b0}};
        head[c] <= {SLOT_W{1'b0}};
        tail[c] <= {SLOT_W{1'b0}};
        tunnel_flag[c] <= {ETHQ_DEPTH{1'b0}};
      end
      read_s1 <= 1'b0;
      tunnel_s1 <= 1'b0;
      job_ahead <= 1'b0;
      job_valid <= 1'b0;
      job_tunnel <= 1'b0;
    end else begin
      for (c = 0; c < NUM_CLASS; c = c + 1) begin
        count[c] <= count_next[c];
        tail[c]  <= tail_next[c];
        if (pop_hit[c]) begin
          head[c] <= head[c] + 1'b1;
        end
      end
      if (enq_ok) begin
        tunnel_flag[enq_class][tail[enq_class]] <= 1'b0;
      end
      if (tok_ok) begin
        tunnel_flag[tok_class][tok_slot] <= 1'b1;
      end

      read_s1   <= pop_s0;
      tunnel_s1 <= tunnel_flag[pop_class][head[pop_class]];
      job_ahead <= pop_s0 || (job_ahead && !job_started);
      if (read_s1) begin
        job_valid  <= 1'b1;
        job_tunnel <= tunnel_s1;
      end else if (job_ready) begin
        job_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (read_s1) begin
      job_entry <= ram_rd_data;
    end
  end

  assign job_handle = job_entry[0+:CELL_IDX_W];
  assign job_len = job_entry[CELL_IDX_W+:LEN_W];
  assign job_vlan_op = job_entry[CELL_IDX_W+LEN_W+:VLAN_OP_W];
  assign job_vid = job_entry[CELL_IDX_W+LEN_W+VLAN_OP_W+:VID_W];
  assign job_pcp = job_entry[CELL_IDX_W+LEN_W+VLAN_OP_W+VID_W+:PCP_W];

endmodule
