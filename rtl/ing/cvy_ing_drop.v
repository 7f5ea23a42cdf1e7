module cvy_ing_drop (
    clk,
    rst_n,
    chan_drop_valid,
    chan_drop_ready,
    chan_drop_reason,
    chan_drop_source,
    shed_drop,
    ing_drop_valid,
    ing_drop_reason,
    ing_drop_source
);

  `include "cvy_defs.vh"

  localparam QUEUE_DEPTH = 4;
  localparam QUEUE_W = 2;
  localparam DROP_W = REASON_W + PORT_W;
  localparam SHED_W = 8;
  localparam NUM_REQ = NUM_CHAN + NUM_ETH;

  input wire clk;
  input wire rst_n;
  input wire [NUM_CHAN-1:0] chan_drop_valid;
  output wire [NUM_CHAN-1:0] chan_drop_ready;
  input wire [NUM_CHAN*REASON_W-1:0] chan_drop_reason;
  input wire [NUM_CHAN*PORT_W-1:0] chan_drop_source;
  input wire [NUM_ETH-1:0] shed_drop;
  output reg ing_drop_valid;
  output reg [REASON_W-1:0] ing_drop_reason;
  output reg [PORT_W-1:0] ing_drop_source;

  wire [NUM_REQ-1:0] req;
  wire [NUM_REQ-1:0] pick;
  wire [NUM_REQ*DROP_W-1:0] head;
  genvar g;
  integer c;

  cvy_ing_rr #(
      .N(NUM_REQ)
  ) u_rr (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (req),
      .take (1'b1),
      .grant(pick)
  );

  // per channel queues of reason and source
  generate
    for (g = 0; g < NUM_CHAN; g = g + 1) begin : g_queue
      reg [DROP_W-1:0] entry[0:QUEUE_DEPTH-1];
      reg [QUEUE_W-1:0] wr_ptr;
      reg [QUEUE_W-1:0] rd_ptr;
      reg [QUEUE_W:0] count;
      wire push;

      assign push = chan_drop_valid[g] && chan_drop_ready[g];
      assign chan_drop_ready[g] = (count != QUEUE_DEPTH[QUEUE_W:0]);
      assign req[g] = (count != {(QUEUE_W + 1) {1'b0}});
      assign head[g*DROP_W+:DROP_W] = entry[rd_ptr];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wr_ptr <= {QUEUE_W{1'b0}};
          rd_ptr <= {QUEUE_W{1'b0}};
          count  <= {(QUEUE_W + 1) {1'b0}};
        end else begin
          if (push) begin
            wr_ptr <= wr_ptr + 1'b1;
          end
          if (pick[g]) begin
            rd_ptr <= rd_ptr + 1'b1;
          end
          count <= count + {{QUEUE_W{1'b0}}, push} - {{QUEUE_W{1'b0}}, pick[g]};
        end
      end

      // the free entry at wr_ptr takes the offer in every cycle, so only
      // the pointer waits for the late valid
      always @(posedge clk) begin
        if (chan_drop_ready[g]) begin
          entry[wr_ptr] <= {
            chan_drop_reason[g*REASON_W+:REASON_W], chan_drop_source[g*PORT_W+:PORT_W]
          };
        end
      end
    end

    // shed frames and PDUs are only counted
    for (g = 0; g < NUM_ETH; g = g + 1) begin : g_shed
      reg [SHED_W-1:0] count;

      assign req[NUM_CHAN+g] = (count != {SHED_W{1'b0}});
      assign head[(NUM_CHAN+g)*DROP_W+:DROP_W] = {
        RSN_BUF_FULL, PORT_ETH0[PORT_W-1:0] + g[PORT_W-1:0]
      };

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count <= {SHED_W{1'b0}};
        end else begin
          count <= count + {{(SHED_W - 1) {1'b0}}, shed_drop[g]} - {{(SHED_W - 1) {1'b0}}, pick[NUM_CHAN+g]};
        end
      end
    end
  endgenerate

  // one report per cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_drop_valid  <= 1'b0;
      ing_drop_reason <= RSN_NONE;
      ing_drop_source <= {PORT_W{1'b0}};
    end else begin
      ing_drop_valid <= (req != {NUM_REQ{1'b0}});
      for (c = 0; c < NUM_REQ; c = c + 1) begin
        if (pick[c]) begin
          {ing_drop_reason, ing_drop_source} <= head[c*DROP_W+:DROP_W];
        end
      end
    end
  end

endmodule
