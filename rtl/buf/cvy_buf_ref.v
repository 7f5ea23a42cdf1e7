module cvy_buf_ref (
    clk,
    rst_n,
    ing_desc_wr_valid,
    ing_desc_wr_handle,
    ing_desc_wr_len,
    ing_abort_valid,
    ing_abort_ready,
    ing_abort_handle,
    ing_abort_ncell,
    sta_ref_valid,
    sta_ref_handle,
    sta_ref_count,
    egr_ref_dec_valid,
    egr_ref_dec_ready,
    egr_ref_dec_handle,
    egr_ref_dec_count,
    req_valid,
    req_handle,
    req_ncell
);

  `include "cvy_defs.vh"

  localparam COUNT_W = PORT_W;
  localparam ABORT_W = NCELL_W + CELL_IDX_W;
  localparam DEC_W = COUNT_W + CELL_IDX_W;
  localparam CELL_SHIFT = $clog2(CELL_BYTES);

  input wire clk;
  input wire rst_n;
  input wire ing_desc_wr_valid;
  input wire [CELL_IDX_W-1:0] ing_desc_wr_handle;
  input wire [LEN_W-1:0] ing_desc_wr_len;
  input wire ing_abort_valid;
  output wire ing_abort_ready;
  input wire [CELL_IDX_W-1:0] ing_abort_handle;
  input wire [NCELL_W-1:0] ing_abort_ncell;
  input wire sta_ref_valid;
  input wire [CELL_IDX_W-1:0] sta_ref_handle;
  input wire [COUNT_W-1:0] sta_ref_count;
  input wire egr_ref_dec_valid;
  output wire egr_ref_dec_ready;
  input wire [CELL_IDX_W-1:0] egr_ref_dec_handle;
  input wire [COUNT_W-1:0] egr_ref_dec_count;
  output wire req_valid;
  output wire [CELL_IDX_W-1:0] req_handle;
  output wire [NCELL_W-1:0] req_ncell;

  // cell counts from descriptor writes
  reg desc_valid_s1;
  reg [CELL_IDX_W-1:0] desc_handle_s1;
  reg [LEN_W-1:0] desc_len_s1;
  wire [NCELL_W-1:0] desc_whole_s1;
  wire desc_part_s1;
  wire [NCELL_W-1:0] desc_ncell_s1;
  reg desc_valid_s2;
  reg [CELL_IDX_W-1:0] desc_handle_s2;
  reg [NCELL_W-1:0] desc_ncell_s2;

  // operation select
  reg set_valid_s0;
  reg [CELL_IDX_W-1:0] set_handle_s0;
  reg [COUNT_W-1:0] set_count_s0;
  wire dec_valid;
  wire [DEC_W-1:0] dec_data;
  wire [CELL_IDX_W-1:0] dec_handle;
  wire [COUNT_W-1:0] dec_count;
  wire dec_pop;
  wire op_valid_s1;
  wire [CELL_IDX_W-1:0] op_handle_s1;

  // read-modify-write
  reg op_valid_s2;
  reg op_set_s2;
  reg [CELL_IDX_W-1:0] op_handle_s2;
  reg [COUNT_W-1:0] set_count_s2;
  reg [COUNT_W-1:0] dec_count_s2;
  wire [COUNT_W-1:0] count_rd_s2;
  wire [NCELL_W-1:0] ncell_rd_s2;
  wire fwd3_s2;
  wire fwd4_s2;
  wire [COUNT_W-1:0] old_count_s2;
  wire [COUNT_W-1:0] new_count_s2;
  wire [NCELL_W-1:0] ncell_s2;
  reg op_valid_s3;
  reg [CELL_IDX_W-1:0] op_handle_s3;
  reg [COUNT_W-1:0] new_count_s3;
  reg [NCELL_W-1:0] ncell_s3;
  reg zero_s3;
  reg op_valid_s4;
  reg [CELL_IDX_W-1:0] op_handle_s4;
  reg [COUNT_W-1:0] new_count_s4;

  // free request merge
  wire abort_valid;
  wire [ABORT_W-1:0] abort_data;
  wire [CELL_IDX_W-1:0] abort_handle;
  wire [NCELL_W-1:0] abort_ncell;
  wire abort_pop;
  wire ref_free_s3;

  // a frame of len bytes holds max(1, ceil(len / 32)) cells
  assign desc_whole_s1 = desc_len_s1[LEN_W-1:CELL_SHIFT];
  assign desc_part_s1 = |desc_len_s1[CELL_SHIFT-1:0];
  assign desc_ncell_s1 = (desc_whole_s1 == {NCELL_W{1'b0}}) ? {{(NCELL_W - 1) {1'b0}}, 1'b1} :
      desc_whole_s1 + {{(NCELL_W - 1) {1'b0}}, desc_part_s1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_valid_s1 <= 1'b0;
      desc_valid_s2 <= 1'b0;
    end else begin
      desc_valid_s1 <= ing_desc_wr_valid;
      desc_valid_s2 <= desc_valid_s1;
    end
  end

  always @(posedge clk) begin
    desc_handle_s1 <= ing_desc_wr_handle;
    desc_len_s1 <= ing_desc_wr_len;
    desc_handle_s2 <= desc_handle_s1;
    desc_ncell_s2 <= desc_ncell_s1;
  end

  cvy_ram_tp #(
      .DEPTH(NUM_CELL),
      .WIDTH(NCELL_W)
  ) u_ncell_ram (
      .clk(clk),
      .rd_en(op_valid_s1),
      .rd_addr(op_handle_s1),
      .rd_data(ncell_rd_s2),
      .wr_en(desc_valid_s1),
      .wr_addr(desc_handle_s1),
      .wr_data(desc_ncell_s1)
  );

  // commit writes cannot wait, decrements take the cycles they leave
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_valid_s0 <= 1'b0;
    end else begin
      set_valid_s0 <= sta_ref_valid;
    end
  end

  always @(posedge clk) begin
    set_handle_s0 <= sta_ref_handle;
    set_count_s0  <= sta_ref_count;
  end

  cvy_buf_skid #(
      .WIDTH(DEC_W)
  ) u_dec_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(egr_ref_dec_valid),
      .in_ready(egr_ref_dec_ready),
      .in_data({egr_ref_dec_count, egr_ref_dec_handle}),
      .out_valid(dec_valid),
      .out_ready(dec_pop),
      .out_data(dec_data)
  );

  assign dec_count = dec_data[CELL_IDX_W+:COUNT_W];
  assign dec_handle = dec_data[CELL_IDX_W-1:0];

  assign dec_pop = ~set_valid_s0;
  assign op_valid_s1 = set_valid_s0 | dec_valid;
  assign op_handle_s1 = set_valid_s0 ? set_handle_s0 : dec_handle;

  cvy_ram_tp #(
      .DEPTH(NUM_CELL),
      .WIDTH(COUNT_W)
  ) u_count_ram (
      .clk(clk),
      .rd_en(op_valid_s1),
      .rd_addr(op_handle_s1),
      .rd_data(count_rd_s2),
      .wr_en(op_valid_s3),
      .wr_addr(op_handle_s3),
      .wr_data(new_count_s3)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_s2 <= 1'b0;
      op_valid_s3 <= 1'b0;
      op_valid_s4 <= 1'b0;
      zero_s3 <= 1'b0;
    end else begin
      op_valid_s2 <= op_valid_s1;
      op_valid_s3 <= op_valid_s2;
      op_valid_s4 <= op_valid_s3;
      zero_s3 <= op_valid_s2 && (new_count_s2 == {COUNT_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    op_set_s2 <= set_valid_s0;
    op_handle_s2 <= op_handle_s1;
    set_count_s2 <= set_count_s0;
    dec_count_s2 <= dec_count;
    op_handle_s3 <= op_handle_s2;
    new_count_s3 <= new_count_s2;
    ncell_s3 <= ncell_s2;
    op_handle_s4 <= op_handle_s3;
    new_count_s4 <= new_count_s3;
  end

  // the RAM misses the write in s3 and the one that landed with this read;
  // s3 is the younger and wins
  assign fwd3_s2 = op_valid_s3 && (op_handle_s3 == op_handle_s2);
  assign fwd4_s2 = op_valid_s4 && (op_handle_s4 == op_handle_s2);
  assign old_count_s2 = fwd3_s2 ? new_count_s3 : fwd4_s2 ? new_count_s4 : count_rd_s2;
  assign new_count_s2 = op_set_s2 ? set_count_s2 : old_count_s2 - dec_count_s2;

  // a descriptor written in the cycle of the read is not in it yet
  assign ncell_s2 = (desc_valid_s2 && (desc_handle_s2 == op_handle_s2)) ? desc_ncell_s2 : ncell_rd_s2;

  // frees from reference counts and from aborts share one queue port; the
  // reference path cannot wait, so aborts take the other cycles
  cvy_buf_skid #(
      .WIDTH(ABORT_W)
  ) u_abort_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ing_abort_valid),
      .in_ready(ing_abort_ready),
      .in_data({ing_abort_ncell, ing_abort_handle}),
      .out_valid(abort_valid),
      .out_ready(abort_pop),
      .out_data(abort_data)
  );

  assign abort_ncell = abort_data[CELL_IDX_W+:NCELL_W];
  assign abort_handle = abort_data[CELL_IDX_W-1:0];
  assign ref_free_s3 = op_valid_s3 & zero_s3;
  assign abort_pop = ~ref_free_s3;

  // an abort of zero cells has nothing to return
  assign req_valid = ref_free_s3 | (abort_valid & (abort_ncell != {NCELL_W{1'b0}}));
  assign req_handle = ref_free_s3 ? op_handle_s3 : abort_handle;
  assign req_ncell = ref_free_s3 ? ncell_s3 : abort_ncell;

endmodule
