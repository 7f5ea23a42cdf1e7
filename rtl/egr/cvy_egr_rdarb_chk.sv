module cvy_egr_rdarb_chk #(
    parameter NUM = 20,
    parameter WIDTH = 12,
    parameter INDEX_W = 5
) (
    clk,
    rst_n,
    req_valid,
    req_ready,
    out_valid,
    out_ready,
    out_data,
    out_index
);

  input logic clk;
  input logic rst_n;
  input logic [NUM-1:0] req_valid;
  input logic [NUM-1:0] req_ready;
  input logic out_valid;
  input logic out_ready;
  input logic [WIDTH-1:0] out_data;
  input logic [INDEX_W-1:0] out_index;

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(req_ready));

  a_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (req_ready & ~req_valid) == '0);

  a_index_range :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_index < NUM);

  // request to the buffer held until accepted
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(out_data) && $stable(out_index));

  // a waiting requester sees at most one grant to every other requester
  logic [$clog2(NUM+1)-1:0] passed[NUM];

  for (genvar i = 0; i < NUM; i++) begin : g_fair
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passed[i] <= '0;
      end else if (!req_valid[i] || req_ready[i]) begin
        passed[i] <= '0;
      end else if (req_ready != '0) begin
        passed[i] <= passed[i] + 1'b1;
      end
    end

    a_fair :
    assert property (@(posedge clk) disable iff (!rst_n) passed[i] < NUM);
  end

endmodule

bind cvy_egr_rdarb cvy_egr_rdarb_chk #(
    .NUM(NUM),
    .WIDTH(WIDTH),
    .INDEX_W(INDEX_W)
) u_rdarb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid(req_valid),
    .req_ready(req_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data),
    .out_index(out_index)
);
