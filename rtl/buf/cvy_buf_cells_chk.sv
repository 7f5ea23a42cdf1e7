module cvy_buf_cells_chk (
    clk,
    rst_n,
    wr_valid_s1,
    wr_go_s1,
    rd_valid_s1,
    rd_go_s1,
    wr_sel_s2,
    rd_sel_s2
);

  localparam BANK_W = 4;
  localparam BANKS = 1 << BANK_W;

  input logic clk;
  input logic rst_n;
  input logic wr_valid_s1;
  input logic wr_go_s1;
  input logic rd_valid_s1;
  input logic rd_go_s1;
  input logic [BANKS-1:0] wr_sel_s2;
  input logic [BANKS-1:0] rd_sel_s2;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // a head that lost a conflict goes in the next cycle
  a_wr_no_starve :
  assert property (wr_valid_s1 && !wr_go_s1 |=> wr_go_s1)
  else $error("cell write waited twice in a row");

  a_rd_no_starve :
  assert property (rd_valid_s1 && !rd_go_s1 |=> rd_go_s1)
  else $error("cell read waited twice in a row");

  a_conflict_served :
  assert property (wr_valid_s1 || rd_valid_s1 |-> wr_go_s1 || rd_go_s1)
  else $error("no bank access granted to a waiting request");

  a_one_access_per_bank :
  assert property ((wr_sel_s2 & rd_sel_s2) == '0)
  else $error("bank read and written in one cycle");

  a_one_hot :
  assert property ($onehot0(wr_sel_s2) && $onehot0(rd_sel_s2))
  else $error("more than one bank selected by one request");

endmodule

bind cvy_buf_cells cvy_buf_cells_chk u_cvy_buf_cells_chk (.*);
