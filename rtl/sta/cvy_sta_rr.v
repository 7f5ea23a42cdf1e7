module cvy_sta_rr (
    clk,
    rst_n,
    req,
    advance,
    grant
);

  parameter N = 5;

  input wire clk;
  input wire rst_n;
  input wire [N-1:0] req;
  input wire advance;
  output wire [N-1:0] grant;

  // ones above the last granted requester
  reg  [N-1:0] above;
  wire [N-1:0] req_above;
  wire [N-1:0] pick_above;
  wire [N-1:0] pick_any;

  assign req_above = req & above;
  assign pick_above = req_above & (~req_above + 1'b1);
  assign pick_any = req & (~req + 1'b1);
  assign grant = (|req_above) ? pick_above : pick_any;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above <= {N{1'b0}};
    end else if (advance && (|grant)) begin
      above <= ~((grant << 1) - 1'b1);
    end
  end

endmodule
