module cvy_rel_tree (
    clk,
    rst_n,
    leaf_key,
    min_key,
    min_index
);

  parameter LEAVES = 40;
  parameter KEY_W = 10;

  // two comparator levels between registers, and a register at the output
  localparam LEVELS = $clog2(LEAVES);
  localparam SPAN = 1 << LEVELS;
  localparam INDEX_W = LEVELS;
  localparam NODE_W = KEY_W + INDEX_W;

  input wire clk;
  input wire rst_n;
  input wire [LEAVES*KEY_W-1:0] leaf_key;
  output wire [KEY_W-1:0] min_key;
  output wire [INDEX_W-1:0] min_index;

  // level l holds SPAN >> l nodes of {key, index}
  wire [SPAN*NODE_W-1:0] level_in[0:LEVELS];

  genvar level;
  genvar node;

  generate
    for (node = 0; node < SPAN; node = node + 1) begin : g_leaf
      localparam [INDEX_W-1:0] LEAF_INDEX = node;
      if (node < LEAVES) begin : g_used
        assign level_in[0][node*NODE_W+:NODE_W] = {leaf_key[node*KEY_W+:KEY_W], LEAF_INDEX};
      end else begin : g_pad
        assign level_in[0][node*NODE_W+:NODE_W] = {{KEY_W{1'b1}}, LEAF_INDEX};
      end
    end

    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam NODES = SPAN >> (level + 1);
      wire [NODES*NODE_W-1:0] pick;

      for (node = 0; node < NODES; node = node + 1) begin : g_node
        wire [NODE_W-1:0] left;
        wire [NODE_W-1:0] right;

        assign left = level_in[level][(2*node)*NODE_W+:NODE_W];
        assign right = level_in[level][(2*node+1)*NODE_W+:NODE_W];
        assign pick[node*NODE_W+:NODE_W] =
            (right[NODE_W-1-:KEY_W] < left[NODE_W-1-:KEY_W]) ? right : left;
      end

      if (level % 2 == 1 || level == LEVELS - 1) begin : g_stage
        reg [NODES*NODE_W-1:0] pick_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            pick_q <= {NODES * NODE_W{1'b1}};
          end else begin
            pick_q <= pick;
          end
        end

        assign level_in[level+1][NODES*NODE_W-1:0] = pick_q;
      end else begin : g_comb
        assign level_in[level+1][NODES*NODE_W-1:0] = pick;
      end

      for (node = NODES; node < SPAN; node = node + 1) begin : g_unused
        assign level_in[level+1][node*NODE_W+:NODE_W] = {NODE_W{1'b0}};
      end
    end
  endgenerate

  assign min_key   = level_in[LEVELS][NODE_W-1-:KEY_W];
  assign min_index = level_in[LEVELS][INDEX_W-1:0];

endmodule
