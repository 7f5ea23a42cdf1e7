module cvy_ing_rr (
    clk,
    rst_n,
    req,
    take,
    grant
);

  parameter N = 5;

  input wire clk;
  input wire rst_n;
  input wire [N-1:0] req;
  input wire take;
  output wire [N-1:0] grant;

  // requesters after the last winner come first
  //
  // A requester loses to every requester ahead of it, and that order comes
  // from after_last alone, so a request passes through one masked OR.
  reg  [  N-1:0] after_last;
  wire [N*N-1:0] ahead;

  genvar g;
  genvar other;

  generate
    for (g = 0; g < N; g = g + 1) begin : g_grant
      for (other = 0; other < N; other = other + 1) begin : g_other
        if (other < g) begin : g_below
          assign ahead[g*N+other] = after_last[other] | ~after_last[g];
        end else begin : g_above
          assign ahead[g*N+other] = after_last[other] & ~after_last[g];
        end
      end

      assign grant[g] = req[g] && ((req & ahead[g*N+:N]) == {N{1'b0}});
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      after_last <= {N{1'b0}};
    end else if (take && (grant != {N{1'b0}})) begin
      after_last <= ~((grant << 1) -{{(N - 1) {1'b0}}, 1'b1});
    end
  end

endmodule
