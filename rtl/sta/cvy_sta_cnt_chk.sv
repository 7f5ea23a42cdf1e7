module cvy_sta_cnt_chk (
    clk,
    rst_n,
    init_done,
    live_bank,
    snap_s8,
    count_valid_s8,
    count_read_s8,
    bank_s8,
    read_s9,
    current_s9,
    sta_cnt_swap,
    sta_cnt_rd_done,
    sta_cnt_rd_accept,
    sta_cnt_rd_drop
);

  `include "cvy_defs.vh"

  localparam COUNT_W = 32;
  localparam WORD_W = 2 * COUNT_W;

  input wire clk;
  input wire rst_n;
  input wire init_done;
  input wire live_bank;
  input wire snap_s8;
  input wire count_valid_s8;
  input wire count_read_s8;
  input wire bank_s8;
  input wire read_s9;
  input wire [WORD_W-1:0] current_s9;
  input wire sta_cnt_swap;
  input wire sta_cnt_rd_done;
  input wire [COUNT_W-1:0] sta_cnt_rd_accept;
  input wire [COUNT_W-1:0] sta_cnt_rd_drop;

  logic [WORD_W-1:0] read_value_q;
  logic [WORD_W-1:0] read_value_qq;

  always @(posedge clk) begin
    read_value_q  <= current_s9;
    read_value_qq <= read_value_q;
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_update_live_bank :
  assert property (count_valid_s8 && !count_read_s8 |-> bank_s8 == live_bank);

  a_read_shadow_bank :
  assert property (count_read_s8 |-> !count_valid_s8 && bank_s8 != live_bank);

  a_no_ops_in_sweep :
  assert property (!init_done |-> !count_valid_s8 && !count_read_s8);

  a_swap_once :
  assert property (snap_s8 |=> sta_cnt_swap && live_bank != $past(live_bank));

  a_bank_kept :
  assert property (!snap_s8 |=> live_bank == $past(live_bank));

  a_read_result :
  assert property (read_s9 |-> ##2 sta_cnt_rd_done &&
                   {sta_cnt_rd_drop, sta_cnt_rd_accept} == read_value_qq);

endmodule

bind cvy_sta_cnt cvy_sta_cnt_chk u_cvy_sta_cnt_chk (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .live_bank(live_bank),
    .snap_s8(snap_s8),
    .count_valid_s8(count_valid_s8),
    .count_read_s8(count_read_s8),
    .bank_s8(bank_s8),
    .read_s9(read_s9),
    .current_s9(current_s9),
    .sta_cnt_swap(sta_cnt_swap),
    .sta_cnt_rd_done(sta_cnt_rd_done),
    .sta_cnt_rd_accept(sta_cnt_rd_accept),
    .sta_cnt_rd_drop(sta_cnt_rd_drop)
);
