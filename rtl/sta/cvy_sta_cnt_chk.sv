module cvy_sta_cnt_chk (
    clk,
    rst_n,
    init_done,
    live_bank,
    snap_s8,
    count_valid_s8,
    count_read_s8,
    bank_s8,
    valid_s9,
    read_s9,
    accept_s9,
    bank_s9,
    index_s9,
    current_s9,
    next_s9,
    ram_wr_en,
    ram_wr_addr,
    ram_wr_data,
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
  input wire valid_s9;
  input wire read_s9;
  input wire accept_s9;
  input wire bank_s9;
  input wire [STATE_IDX_W-1:0] index_s9;
  input wire [WORD_W-1:0] current_s9;
  input wire [WORD_W-1:0] next_s9;
  input wire [1:0] ram_wr_en;
  input wire [STATE_IDX_W-1:0] ram_wr_addr;
  input wire [WORD_W-1:0] ram_wr_data;
  input wire sta_cnt_swap;
  input wire sta_cnt_rd_done;
  input wire [COUNT_W-1:0] sta_cnt_rd_accept;
  input wire [COUNT_W-1:0] sta_cnt_rd_drop;

  // Both banks mirrored in program order at the modify stage. The word an
  // update modifies must equal the mirror, so no earlier update was lost,
  // and the mirror of the other bank is left alone.
  logic [WORD_W-1:0] mirror[2][NUM_STATE];
  logic [WORD_W-1:0] read_value_q;
  logic [WORD_W-1:0] read_value_qq;
  logic bank_q;
  wire [WORD_W-1:0] mirror_value = mirror[bank_s9][index_s9];
  wire [COUNT_W-1:0] accept_before = current_s9[0+:COUNT_W];
  wire [COUNT_W-1:0] drop_before = current_s9[COUNT_W+:COUNT_W];
  wire [COUNT_W-1:0] accept_after = next_s9[0+:COUNT_W];
  wire [COUNT_W-1:0] drop_after = next_s9[COUNT_W+:COUNT_W];

  always @(posedge clk) begin
    if (!init_done) begin
      if (ram_wr_en[0]) mirror[0][ram_wr_addr] <= ram_wr_data;
      if (ram_wr_en[1]) mirror[1][ram_wr_addr] <= ram_wr_data;
    end else if (valid_s9) begin
      mirror[bank_s9][index_s9] <= next_s9;
    end
    read_value_q <= current_s9;
    read_value_qq <= read_value_q;
    bank_q <= bank_s9;
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_no_update_lost :
  assert property (valid_s9 |-> current_s9 === mirror_value)
  else
    $error(
        "route counters %0d of bank %0d modified from %h, expected %h",
        $sampled(
            index_s9
        ),
        $sampled(
            bank_s9
        ),
        $sampled(
            current_s9
        ),
        $sampled(
            mirror_value
        )
    );

  a_update_live_bank :
  assert property (count_valid_s8 && !count_read_s8 |-> bank_s8 == live_bank);

  a_read_shadow_bank :
  assert property (count_read_s8 |-> !count_valid_s8 && bank_s8 != live_bank);

  a_one_count :
  assert property (valid_s9 && !read_s9 |->
                   (accept_s9 ? (accept_after == accept_before + 1'b1 && drop_after == drop_before) :
                    (drop_after == drop_before + 1'b1 && accept_after == accept_before)));

  a_read_clears :
  assert property (valid_s9 && read_s9 |-> next_s9 == {WORD_W{1'b0}});

  a_one_bank_written :
  assert property (init_done |-> !(ram_wr_en[0] && ram_wr_en[1]));

  a_written_bank :
  assert property (init_done && valid_s9 |=> ram_wr_en[bank_q] && !ram_wr_en[!bank_q]);

  a_no_ops_in_sweep :
  assert property (!init_done |-> !count_valid_s8 && !count_read_s8);

  a_swap_once :
  assert property (snap_s8 |=> sta_cnt_swap && live_bank != $past(live_bank));

  a_bank_kept :
  assert property (!snap_s8 |=> live_bank == $past(live_bank));

  a_read_result :
  assert property (valid_s9 && read_s9 |-> ##2 sta_cnt_rd_done &&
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
    .valid_s9(valid_s9),
    .read_s9(read_s9),
    .accept_s9(accept_s9),
    .bank_s9(bank_s9),
    .index_s9(index_s9),
    .current_s9(current_s9),
    .next_s9(next_s9),
    .ram_wr_en(ram_wr_en),
    .ram_wr_addr(ram_wr_addr),
    .ram_wr_data(ram_wr_data),
    .sta_cnt_swap(sta_cnt_swap),
    .sta_cnt_rd_done(sta_cnt_rd_done),
    .sta_cnt_rd_accept(sta_cnt_rd_accept),
    .sta_cnt_rd_drop(sta_cnt_rd_drop)
);
