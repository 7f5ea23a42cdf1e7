module tb_cnt_bank (
    input logic clk,
    input logic rst_n,
    output logic wide_init_done,
    input logic wide_valid,
    input logic wide_read,
    input logic [1:0] wide_clear,
    input logic wide_bank,
    input logic [6:0] wide_index,
    input logic [29:0] wide_add,
    output logic wide_read_done,
    output logic [63:0] wide_current,
    output logic narrow_init_done,
    input logic narrow_valid,
    input logic narrow_read,
    input logic [1:0] narrow_clear,
    input logic narrow_bank,
    input logic [1:0] narrow_index,
    input logic [27:0] narrow_add,
    output logic narrow_read_done,
    output logic [31:0] narrow_current
);

  // register unit's counters
  cvy_cnt_bank #(
      .DEPTH(75),
      .HALF_W(32),
      .LOW_ADD_W(13),
      .HIGH_ADD_W(17),
      .SUM_FIRST(1)
  ) u_wide (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(wide_init_done),
      .valid_s1(wide_valid),
      .read_s1(wide_read),
      .clear_s1(wide_clear),
      .bank_s1(wide_bank),
      .index_s1(wide_index),
      .add_s1(wide_add),
      .read_s2(wide_read_done),
      .current_s2(wide_current)
  );

  // Halves of 16 bits wrap every few updates, so the carry into the bits
  // above the amount and the wrap are reached in a short run.
  cvy_cnt_bank #(
      .DEPTH(4),
      .HALF_W(16),
      .LOW_ADD_W(13),
      .HIGH_ADD_W(15),
      .SUM_FIRST(1)
  ) u_narrow (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(narrow_init_done),
      .valid_s1(narrow_valid),
      .read_s1(narrow_read),
      .clear_s1(narrow_clear),
      .bank_s1(narrow_bank),
      .index_s1(narrow_index),
      .add_s1(narrow_add),
      .read_s2(narrow_read_done),
      .current_s2(narrow_current)
  );

endmodule
