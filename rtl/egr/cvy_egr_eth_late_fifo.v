module cvy_egr_eth_late_fifo (
    clk,
    rst_n,
    push,
    push_data,
    pop,
    head_valid,
    head_data,
    full
);

  parameter DEPTH = 8;
  parameter WIDTH = 32;

  localparam CNT_W = $clog2(DEPTH) + 1;
  localparam [CNT_W-1:0] LAST = DEPTH - 1;

  input wire clk;
  input wire rst_n;
  input wire push;
  input wire [WIDTH-1:0] push_data;
  input wire pop;
  output wire head_valid;
  output wire [WIDTH-1:0] head_data;
  output reg full;

  reg push_s1;
  reg [WIDTH-1:0] push_data_s1;
  reg [CNT_W-1:0] used;
  wire [CNT_W-1:0] used_up;
  wire [CNT_W-1:0] used_down;
  wire at_last;
  wire [CNT_W-1:0] unused_count;
  wire unused_full;

  // The FIFO is written a cycle after the push, so the push reaches only the
  // fill count and the input register. The fill count is kept on this side
  // of the register, so the writer sees the full flag it would see without it.
  // The FIFO's slot head keeps the pop off its RAM read and read pointer.
  assign used_up   = pop ? used : used + 1'b1;
  assign used_down = pop ? used - 1'b1 : used;
  assign at_last   = (used == LAST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_s1 <= 1'b0;
      used <= {CNT_W{1'b0}};
      full <= 1'b0;
    end else begin
      push_s1 <= push;
      used <= push ? used_up : used_down;
      full <= push ? (pop ? full : at_last) : (full && !pop);
    end
  end

  always @(posedge clk) begin
    if (push) begin
      push_data_s1 <= push_data;
    end
  end

  cvy_egr_eth_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .SLOT_HEAD(1)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(push_s1),
      .push_data(push_data_s1),
      .pop(pop),
      .head_valid(head_valid),
      .head_data(head_data),
      .count(unused_count),
      .full(unused_full)
  );

endmodule
