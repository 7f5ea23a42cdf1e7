module cvy_rel_tree (
    clk,
    rst_n,
    leaf_key,
    min_key,
    min_index,
    min_hot
);

  parameter LEAVES = 40;
  parameter KEY_W = 10;

  // Each register stage picks one of four nodes, or of two in a last stage
  // of an odd number of levels. Ties go to the lower index.
  localparam LEVELS = $clog2(LEAVES);
  localparam SPAN = 1 << LEVELS;
  localparam INDEX_W = LEVELS;
  localparam NODE_W = KEY_W + INDEX_W;
  localparam STAGES = (LEVELS + 1) / 2;
  // the last stage starts at level BASE
  localparam BASE = 2 * (STAGES - 1);
  localparam BASE_NODES = SPAN >> BASE;
  localparam LOCAL = 1 << BASE;

  input wire clk;
  input wire rst_n;
  input wire [LEAVES*KEY_W-1:0] leaf_key;
  output wire [KEY_W-1:0] min_key;
  output wire [INDEX_W-1:0] min_index;
  output wire [LEAVES-1:0] min_hot;

  // stage s holds SPAN >> 2s nodes of {key, index}
  wire [SPAN*NODE_W-1:0] stage_in  [0:STAGES];
  wire [ BASE_NODES-1:0] last_pick;

  genvar stage;
  genvar node;

  generate
    for (node = 0; node < SPAN; node = node + 1) begin : g_leaf
      localparam [INDEX_W-1:0] LEAF_INDEX = node;
      if (node < LEAVES) begin : g_used
        assign stage_in[0][node*NODE_W+:NODE_W] = {leaf_key[node*KEY_W+:KEY_W], LEAF_INDEX};
      end else begin : g_pad
        assign stage_in[0][node*NODE_W+:NODE_W] = {{KEY_W{1'b1}}, LEAF_INDEX};
      end
    end

    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      localparam WAYS = (2 * stage + 1 < LEVELS) ? 4 : 2;
      localparam NODES = (SPAN >> (2 * stage)) / WAYS;
      wire [NODES*NODE_W-1:0] pick;
      reg  [NODES*NODE_W-1:0] pick_q;

      for (node = 0; node < NODES; node = node + 1) begin : g_node
        wire [WAYS*NODE_W-1:0] in;
        wire [WAYS-1:0] wins;

        assign in = stage_in[stage][node*WAYS*NODE_W+:WAYS*NODE_W];

        // all pairs compared at once, so that one compare and one select
        // stand between the registers
        if (WAYS == 4) begin : g_four
          wire [KEY_W-1:0] key_a = in[NODE_W-1-:KEY_W];
          wire [KEY_W-1:0] key_b = in[2*NODE_W-1-:KEY_W];
          wire [KEY_W-1:0] key_c = in[3*NODE_W-1-:KEY_W];
          wire [KEY_W-1:0] key_d = in[4*NODE_W-1-:KEY_W];
          wire b_a = (key_b < key_a);
          wire c_a = (key_c < key_a);
          wire d_a = (key_d < key_a);
          wire c_b = (key_c < key_b);
          wire d_b = (key_d < key_b);
          wire d_c = (key_d < key_c);

          assign wins[0] = !b_a && !c_a && !d_a;
          assign wins[1] = b_a && !c_b && !d_b;
          assign wins[2] = c_a && c_b && !d_c;
          assign wins[3] = d_a && d_b && d_c;
          assign pick[node*NODE_W+:NODE_W] =
              ({NODE_W{wins[0]}} & in[0+:NODE_W]) | ({NODE_W{wins[1]}} & in[NODE_W+:NODE_W]) |
              ({NODE_W{wins[2]}} & in[2*NODE_W+:NODE_W]) | ({NODE_W{wins[3]}} & in[3*NODE_W+:NODE_W]);
        end else begin : g_two
          wire b_a = (in[2*NODE_W-1-:KEY_W] < in[NODE_W-1-:KEY_W]);

          assign wins[0] = !b_a;
          assign wins[1] = b_a;
          assign pick[node*NODE_W+:NODE_W] = b_a ? in[NODE_W+:NODE_W] : in[0+:NODE_W];
        end

        if (stage == STAGES - 1) begin : g_last
          assign last_pick = wins;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pick_q <= {NODES * NODE_W{1'b1}};
        end else begin
          pick_q <= pick;
        end
      end

      assign stage_in[stage+1][NODES*NODE_W-1:0] = pick_q;
      if (NODES < SPAN) begin : g_unused
        assign stage_in[stage+1][SPAN*NODE_W-1:NODES*NODE_W] = {(SPAN - NODES) * NODE_W{1'b0}};
      end
    end
  endgenerate

  assign min_key   = stage_in[STAGES][NODE_W-1-:KEY_W];
  assign min_index = stage_in[STAGES][INDEX_W-1:0];

  // One-hot index, for selects without a decode behind the last register.
  // The last stage registers the low index bits of each of its input nodes
  // decoded, and which node won, and an AND joins the two.
  reg [LEAVES-1:0] local_hot;
  reg [BASE_NODES-1:0] node_hot;
  integer base_node;
  integer local_leaf;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_hot <= {LEAVES{1'b0}};
      node_hot  <= {BASE_NODES{1'b0}};
    end else begin
      node_hot <= last_pick;
      for (base_node = 0; base_node < BASE_NODES; base_node = base_node + 1) begin
        for (local_leaf = 0; local_leaf < LOCAL; local_leaf = local_leaf + 1) begin
          if (base_node * LOCAL + local_leaf < LEAVES) begin
            local_hot[base_node*LOCAL+local_leaf] <=
                (stage_in[STAGES-1][base_node*NODE_W+:BASE] == local_leaf[BASE-1:0]);
          end
        end
      end
    end
  end

  genvar leaf;
  generate
    for (leaf = 0; leaf < LEAVES; leaf = leaf + 1) begin : g_hot
      assign min_hot[leaf] = local_hot[leaf] && node_hot[leaf/LOCAL];
    end
  endgenerate

endmodule
