module cvy_sync_reset (
    clk,
    rst_n_in,
    rst_n_out,
    rst_n_local,
    released
);

  input wire clk;
  input wire rst_n_in;
  output wire rst_n_out;
  output wire rst_n_local;
  output wire released;

  reg meta_n;
  reg [1:0] sync_n;
  reg copy_n;

  // Three copies of the last stage sample the first stage at the same edge,
  // so they rise in the same cycle. One leaves the unit, one resets its own
  // registers and one is read by logic, so each net keeps its load small and
  // the reset nets stay off data paths.
  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      meta_n <= 1'b0;
      sync_n <= 2'b00;
      copy_n <= 1'b0;
    end else begin
      meta_n <= 1'b1;
      sync_n <= {2{meta_n}};
      copy_n <= meta_n;
    end
  end

  assign rst_n_out   = sync_n[0];
  assign rst_n_local = sync_n[1];
  assign released    = copy_n;

endmodule
