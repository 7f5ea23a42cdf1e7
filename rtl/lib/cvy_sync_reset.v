module cvy_sync_reset (
    clk,
    rst_n_in,
    rst_n_out
);

  input wire clk;
  input wire rst_n_in;
  output wire rst_n_out;

  reg meta_n;
  reg sync_n;

  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      meta_n <= 1'b0;
      sync_n <= 1'b0;
    end else begin
      meta_n <= 1'b1;
      sync_n <= meta_n;
    end
  end

  assign rst_n_out = sync_n;

endmodule
