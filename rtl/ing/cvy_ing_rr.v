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
  reg  [N-1:0] after_last;
  wire [N-1:0] req_after;
  wire [N-1:0] first_after;
  wire [N-1:0] first_any;

  assign req_after = req & after_last;
  assign first_after = req_after & (~req_after + {{(N - 1) {1'b0}}, 1'b1});
  assign first_any = req & (~req + {{(N - 1) {1'b0}}, 1'b1});
  assign grant = (req_after != {N{1'b0}}) ? first_after : first_any;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      after_last <= {N{1'b0}};
    end else if (take && (grant != {N{1'b0}})) begin
      after_last <= ~((grant << 1) -{{(N - 1) {1'b0}}, 1'b1});
    end
  end

endmodule
