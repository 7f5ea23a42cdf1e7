module cvy_rel_free_chk (
    clk,
    rst_n,
    take,
    free_valid,
    free_next,
    count
);

  input wire clk;
  input wire rst_n;
  input wire take;
  input wire free_valid;
  input wire free_next;
  input wire [1:0] count;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_take_free :
  assert property (take |-> free_valid)
  else $error("free entry taken from an empty list");

  a_count :
  assert property (count <= 2'd2);

  a_next :
  assert property (free_next |=> free_valid);

  c_run_dry :
  cover property (free_valid ##1 !free_valid);

endmodule

bind cvy_rel_free cvy_rel_free_chk u_cvy_rel_free_chk (
    .clk(clk),
    .rst_n(rst_n),
    .take(take),
    .free_valid(free_valid),
    .free_next(free_next),
    .count(count)
);
