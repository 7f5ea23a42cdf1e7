module cvy_cnt_bank_chk (
    clk,
    rst_n,
    init_done,
    valid_s1,
    valid_s2,
    read_s2,
    clear_s2,
    bank_s2,
    index_s2,
    add_s2,
    current_s2,
    next_s2,
    ram_wr_en,
    ram_wr_addr,
    ram_wr_data
);

  parameter DEPTH = 64;
  parameter HALF_W = 32;
  parameter LOW_ADD_W = 1;
  parameter HIGH_ADD_W = 1;

  localparam INDEX_W = $clog2(DEPTH);
  localparam WORD_W = 2 * HALF_W;
  localparam ADD_W = LOW_ADD_W + HIGH_ADD_W;

  input wire clk;
  input wire rst_n;
  input wire init_done;
  input wire valid_s1;
  input wire valid_s2;
  input wire read_s2;
  input wire [1:0] clear_s2;
  input wire bank_s2;
  input wire [INDEX_W-1:0] index_s2;
  input wire [ADD_W-1:0] add_s2;
  input wire [WORD_W-1:0] current_s2;
  input wire [WORD_W-1:0] next_s2;
  input wire [1:0] ram_wr_en;
  input wire [INDEX_W-1:0] ram_wr_addr;
  input wire [WORD_W-1:0] ram_wr_data;

  // Both banks mirrored in program order at the modify stage. The word an
  // operation modifies must equal the mirror, so no earlier update was lost.
  logic [WORD_W-1:0] mirror[2][DEPTH];
  logic bank_q;
  wire [WORD_W-1:0] mirror_value = mirror[bank_s2][index_s2];
  wire [HALF_W-1:0] low_before = current_s2[0+:HALF_W];
  wire [HALF_W-1:0] high_before = current_s2[HALF_W+:HALF_W];
  wire [HALF_W-1:0] low_after = next_s2[0+:HALF_W];
  wire [HALF_W-1:0] high_after = next_s2[HALF_W+:HALF_W];
  wire [HALF_W-1:0] low_add = HALF_W'(add_s2[0+:LOW_ADD_W]);
  wire [HALF_W-1:0] high_add = HALF_W'(add_s2[LOW_ADD_W+:HIGH_ADD_W]);

  always @(posedge clk) begin
    if (!init_done) begin
      if (ram_wr_en[0]) mirror[0][ram_wr_addr] <= ram_wr_data;
      if (ram_wr_en[1]) mirror[1][ram_wr_addr] <= ram_wr_data;
    end else if (valid_s2) begin
      mirror[bank_s2][index_s2] <= next_s2;
    end
    bank_q <= bank_s2;
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_no_update_lost :
  assert property (valid_s2 |-> current_s2 === mirror_value)
  else
    $error(
        "counter word %0d of bank %0d modified from %h, expected %h",
        $sampled(
            index_s2
        ),
        $sampled(
            bank_s2
        ),
        $sampled(
            current_s2
        ),
        $sampled(
            mirror_value
        )
    );

  a_update_adds :
  assert property (valid_s2 && !read_s2 |->
                   low_after == low_before + low_add && high_after == high_before + high_add);

  a_read_clears :
  assert property (valid_s2 && read_s2 |->
                   low_after == (clear_s2[0] ? '0 : low_before) &&
                   high_after == (clear_s2[1] ? '0 : high_before));

  a_no_ops_in_sweep :
  assert property (!init_done |-> !valid_s1);

  a_one_bank_written :
  assert property (init_done |-> !(ram_wr_en[0] && ram_wr_en[1]));

  a_written_bank :
  assert property (init_done && valid_s2 |=> ram_wr_en[bank_q] && !ram_wr_en[!bank_q]);

endmodule

bind cvy_cnt_bank cvy_cnt_bank_chk #(
    .DEPTH(DEPTH),
    .HALF_W(HALF_W),
    .LOW_ADD_W(LOW_ADD_W),
    .HIGH_ADD_W(HIGH_ADD_W)
) u_cvy_cnt_bank_chk (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .valid_s1(valid_s1),
    .valid_s2(valid_s2),
    .read_s2(read_s2),
    .clear_s2(clear_s2),
    .bank_s2(bank_s2),
    .index_s2(index_s2),
    .add_s2(add_s2),
    .current_s2(current_s2),
    .next_s2(next_s2),
    .ram_wr_en(ram_wr_en),
    .ram_wr_addr(ram_wr_addr),
    .ram_wr_data(ram_wr_data)
);
