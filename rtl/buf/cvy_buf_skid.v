module cvy_buf_skid (
    clk,
    rst_n,
    in_valid,
    in_ready,
    in_data,
    out_valid,
    out_ready,
    out_data
);

  parameter WIDTH = 8;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  output wire in_ready;
  input wire [WIDTH-1:0] in_data;
  output wire out_valid;
  input wire out_ready;
  output wire [WIDTH-1:0] out_data;

  reg head_valid;
  reg spare_valid;
  reg [WIDTH-1:0] head_data;
  reg [WIDTH-1:0] spare_data;
  wire push;
  wire head_free;

  // ready depends only on the spare slot, so it comes straight from a flop
  assign in_ready = ~spare_valid;
  assign push = in_valid & ~spare_valid;
  assign head_free = ~head_valid | out_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid  <= 1'b0;
      spare_valid <= 1'b0;
    end else if (head_free) begin
      head_valid  <= spare_valid | push;
      spare_valid <= 1'b0;
    end else if (push) begin
      spare_valid <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (head_free) begin
      if (spare_valid) begin
        head_data <= spare_data;
      end else if (push) begin
        head_data <= in_data;
      end
    end else if (push) begin
      spare_data <= in_data;
    end
  end

  assign out_valid = head_valid;
  assign out_data  = head_data;

endmodule
