module cvy_buf_ref (
    clk,
    rst_n,
    init_done,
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
    set_rd_valid,
    set_rd_handle,
    set_rd_len,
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
  localparam SET_W = NCELL_W + COUNT_W;
  localparam ABORT_W = NCELL_W + CELL_IDX_W;
  localparam DEC_W = COUNT_W + CELL_IDX_W;
  localparam FREE_W = NCELL_W + CELL_IDX_W;
  localparam CELL_SHIFT = $clog2(CELL_BYTES);
  localparam SET_LANES = 16;

  // decrement sums of eight handles share a word
  localparam SUM_LANE_W = 3;
  localparam SUM_LANES = 1 << SUM_LANE_W;
  localparam SUM_WORD_W = SUM_LANES * COUNT_W;
  localparam SUM_ADDR_W = CELL_IDX_W - SUM_LANE_W;
  localparam SUM_DEPTH = 1 << SUM_ADDR_W;

  // frees of count-zero commits waiting for the queue port; two commit
  // bursts deep, which also puts the queue in a register file, not flops
  localparam ZERO_DEPTH = 256;
  localparam ZERO_CNT_W = $clog2(ZERO_DEPTH) + 1;

  // decrements stop this many entries short of a full zero queue, which
  // covers the decrements still in flight and the commits behind them
  localparam [ZERO_CNT_W-1:0] ZERO_LIMIT = ZERO_DEPTH - 8;

  input wire clk;
  input wire rst_n;
  output reg init_done;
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
  output wire set_rd_valid;
  output wire [CELL_IDX_W-1:0] set_rd_handle;
  input wire [LEN_W-1:0] set_rd_len;
  input wire egr_ref_dec_valid;
  output wire egr_ref_dec_ready;
  input wire [CELL_IDX_W-1:0] egr_ref_dec_handle;
  input wire [COUNT_W-1:0] egr_ref_dec_count;
  output wire req_valid;
  output wire [CELL_IDX_W-1:0] req_handle;
  output wire [NCELL_W-1:0] req_ncell;

  // sum clear sweep
  reg [CELL_IDX_W:0] sweep;
  wire sweep_done;

  // cell counts from descriptor writes
  reg desc_valid_s1;
  reg [CELL_IDX_W-1:0] desc_handle_s1;
  reg [LEN_W-1:0] desc_len_s1;
  wire [NCELL_W-1:0] desc_ncell_s1;
  reg desc_valid_s2;
  reg [CELL_IDX_W-1:0] desc_handle_s2;
  reg [NCELL_W-1:0] desc_ncell_s2;

  // set pipeline
  reg set_valid_s0;
  reg [CELL_IDX_W-1:0] set_handle_s0;
  reg [COUNT_W-1:0] set_count_s0;
  reg set_valid_s1;
  reg [CELL_IDX_W-1:0] set_handle_s1;
  reg [COUNT_W-1:0] set_count_s1;
  wire [NCELL_W-1:0] len_ncell_s1;
  wire [NCELL_W-1:0] set_ncell_s1;
  reg set_valid_s2;
  reg [CELL_IDX_W-1:0] set_handle_s2;
  reg [COUNT_W-1:0] set_count_s2;
  reg [NCELL_W-1:0] set_ncell_s2;
  reg set_valid_s3;
  reg [CELL_IDX_W-1:0] set_handle_s3;
  reg [COUNT_W-1:0] set_count_s3;
  reg [NCELL_W-1:0] set_ncell_s3;
  wire zero_push_s2;

  // decrement pipeline
  wire dec_valid_s1;
  wire [DEC_W-1:0] dec_data_s1;
  wire [CELL_IDX_W-1:0] dec_handle_s1;
  wire [COUNT_W-1:0] dec_count_s1;
  wire dec_pop;
  wire dec_take_s1;
  reg dec_valid_s2;
  reg [CELL_IDX_W-1:0] dec_handle_s2;
  reg [COUNT_W-1:0] dec_count_s2;
  wire [SET_W-1:0] set_rd_s2;
  wire [SUM_WORD_W-1:0] sum_rd_s2;
  wire [SUM_ADDR_W-1:0] sum_addr_s2;
  wire [SUM_LANE_W-1:0] sum_lane_s2;
  wire [SUM_WORD_W-1:0] old_word_s2;
  wire set_fwd1_s2;
  wire set_fwd2_s2;
  wire set_fwd3_s2;
  wire [COUNT_W-1:0] limit_s2;
  wire [NCELL_W-1:0] ncell_s2;
  reg sum_fwd3_s2;
  reg sum_fwd4_s2;
  wire [COUNT_W-1:0] old_sum_s2;
  wire [COUNT_W:0] new_sum_s2;
  wire free_s2;
  wire [COUNT_W-1:0] sum_wr_s2;
  reg [SUM_WORD_W-1:0] old_word_s3;
  reg [COUNT_W-1:0] sum_wr_s3;
  reg [SUM_WORD_W-1:0] sum_word_s3;
  reg [SUM_WORD_W-1:0] sum_word_s4;
  reg dec_valid_s3;
  reg [CELL_IDX_W-1:0] dec_handle_s3;
  reg [NCELL_W-1:0] ncell_s3;
  reg free_s3;
  wire sum_wr_en;
  wire [SUM_ADDR_W-1:0] sum_wr_addr;
  wire [SUM_WORD_W-1:0] sum_wr_data;

  // free request merge
  wire zero_valid;
  wire [FREE_W-1:0] zero_data;
  wire zero_pop;
  reg [ZERO_CNT_W-1:0] zero_count;
  wire abort_valid;
  wire [ABORT_W-1:0] abort_data;
  wire [CELL_IDX_W-1:0] abort_handle;
  wire [NCELL_W-1:0] abort_ncell;
  wire abort_pop;
  wire ref_free_s3;

  // sum clear sweep
  assign sweep_done = sweep[CELL_IDX_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep <= {(CELL_IDX_W + 1) {1'b0}};
      init_done <= 1'b0;
    end else begin
      if (!sweep_done) begin
        sweep <= sweep + 1'b1;
      end
      init_done <= sweep_done;
    end
  end

  // a frame of len bytes holds max(1, ceil(len / 32)) cells
  function [NCELL_W-1:0] cell_count(input [LEN_W-1:0] len);
    reg [NCELL_W-1:0] whole;
    begin
      whole = len[LEN_W-1:CELL_SHIFT];
      if (whole == {NCELL_W{1'b0}}) begin
        cell_count = {{(NCELL_W - 1) {1'b0}}, 1'b1};
      end else begin
        cell_count = whole + {{(NCELL_W - 1) {1'b0}}, |len[CELL_SHIFT-1:0]};
      end
    end
  endfunction

  assign desc_ncell_s1 = cell_count(desc_len_s1);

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

  // the cell count comes from the length in the descriptor RAM, read in
  // s0; a commit takes that read port ahead of the egress
  assign set_rd_valid  = set_valid_s0;
  assign set_rd_handle = set_handle_s0;
  assign len_ncell_s1  = cell_count(set_rd_len);

  // set pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_valid_s0 <= 1'b0;
      set_valid_s1 <= 1'b0;
      set_valid_s2 <= 1'b0;
      set_valid_s3 <= 1'b0;
    end else begin
      set_valid_s0 <= sta_ref_valid;
      set_valid_s1 <= set_valid_s0;
      set_valid_s2 <= set_valid_s1;
      set_valid_s3 <= set_valid_s2;
    end
  end

  always @(posedge clk) begin
    set_handle_s0 <= sta_ref_handle;
    set_count_s0  <= sta_ref_count;
    set_handle_s1 <= set_handle_s0;
    set_count_s1  <= set_count_s0;
    set_handle_s2 <= set_handle_s1;
    set_count_s2  <= set_count_s1;
    set_ncell_s2  <= set_ncell_s1;
    set_handle_s3 <= set_handle_s2;
    set_count_s3  <= set_count_s2;
    set_ncell_s3  <= set_ncell_s2;
  end

  // a descriptor written in the cycle of the read is not in it yet
  assign set_ncell_s1 = (desc_valid_s2 && (desc_handle_s2 == set_handle_s1)) ? desc_ncell_s2 :
      len_ncell_s1;

  cvy_ram_tp_packed #(
      .DEPTH(NUM_CELL),
      .WIDTH(SET_W),
      .LANES(SET_LANES)
  ) u_set_ram (
      .clk(clk),
      .rd_en(dec_take_s1),
      .rd_addr(dec_handle_s1),
      .rd_data(set_rd_s2),
      .wr_en(set_valid_s2),
      .wr_addr(set_handle_s2),
      .wr_data({set_ncell_s2, set_count_s2})
  );

  assign zero_push_s2 = set_valid_s2 & (set_count_s2 == {COUNT_W{1'b0}});

  // decrement pipeline
  cvy_buf_skid #(
      .WIDTH(DEC_W)
  ) u_dec_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(egr_ref_dec_valid),
      .in_ready(egr_ref_dec_ready),
      .in_data({egr_ref_dec_count, egr_ref_dec_handle}),
      .out_valid(dec_valid_s1),
      .out_ready(dec_pop),
      .out_data(dec_data_s1)
  );

  assign dec_count_s1 = dec_data_s1[CELL_IDX_W+:COUNT_W];
  assign dec_handle_s1 = dec_data_s1[CELL_IDX_W-1:0];

  assign dec_pop = sweep_done & (zero_count < ZERO_LIMIT);
  assign dec_take_s1 = dec_valid_s1 & dec_pop;

  cvy_ram_tp #(
      .DEPTH(SUM_DEPTH),
      .WIDTH(SUM_WORD_W)
  ) u_sum_ram (
      .clk(clk),
      .rd_en(dec_take_s1),
      .rd_addr(dec_handle_s1[CELL_IDX_W-1:SUM_LANE_W]),
      .rd_data(sum_rd_s2),
      .wr_en(sum_wr_en),
      .wr_addr(sum_wr_addr),
      .wr_data(sum_wr_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_s2 <= 1'b0;
      dec_valid_s3 <= 1'b0;
      free_s3 <= 1'b0;
    end else begin
      dec_valid_s2 <= dec_take_s1;
      dec_valid_s3 <= dec_valid_s2;
      free_s3 <= dec_valid_s2 & free_s2;
    end
  end

  always @(posedge clk) begin
    dec_handle_s2 <= dec_handle_s1;
    dec_count_s2 <= dec_count_s1;
    dec_handle_s3 <= dec_handle_s2;
    old_word_s3 <= old_word_s2;
    sum_wr_s3 <= sum_wr_s2;
    ncell_s3 <= ncell_s2;
    sum_word_s4 <= sum_word_s3;
  end

  // sets from the cycle of the read onward are not in the set RAM yet; the
  // youngest wins
  assign set_fwd1_s2 = set_valid_s1 && (set_handle_s1 == dec_handle_s2);
  assign set_fwd2_s2 = set_valid_s2 && (set_handle_s2 == dec_handle_s2);
  assign set_fwd3_s2 = set_valid_s3 && (set_handle_s3 == dec_handle_s2);
  assign {ncell_s2, limit_s2} = set_fwd1_s2 ? {set_ncell_s1, set_count_s1} :
      set_fwd2_s2 ? {set_ncell_s2, set_count_s2} :
      set_fwd3_s2 ? {set_ncell_s3, set_count_s3} : set_rd_s2;

  // The sum RAM misses the write in s3 and the one that landed with this
  // read, and s3 is the younger and wins. Both are whole words, so a
  // decrement of another handle in the same word is carried along. The
  // word matches are found in s1, and the new sum goes into its word in s3.
  assign sum_addr_s2 = dec_handle_s2[CELL_IDX_W-1:SUM_LANE_W];
  assign sum_lane_s2 = dec_handle_s2[SUM_LANE_W-1:0];

  always @(posedge clk) begin
    sum_fwd3_s2 <= dec_valid_s2 && (sum_addr_s2 == dec_handle_s1[CELL_IDX_W-1:SUM_LANE_W]);
    sum_fwd4_s2 <= dec_valid_s3 &&
        (dec_handle_s3[CELL_IDX_W-1:SUM_LANE_W] == dec_handle_s1[CELL_IDX_W-1:SUM_LANE_W]);
  end

  always @* begin
    sum_word_s3 = old_word_s3;
    sum_word_s3[dec_handle_s3[SUM_LANE_W-1:0]*COUNT_W+:COUNT_W] = sum_wr_s3;
  end

  assign old_word_s2 = sum_fwd3_s2 ? sum_word_s3 : sum_fwd4_s2 ? sum_word_s4 : sum_rd_s2;
  assign old_sum_s2 = old_word_s2[sum_lane_s2*COUNT_W+:COUNT_W];

  // the last reference frees the frame and leaves the sum at zero for the
  // next frame of this handle
  assign new_sum_s2 = {1'b0, old_sum_s2} + {1'b0, dec_count_s2};
  assign free_s2 = (new_sum_s2 == {1'b0, limit_s2});
  assign sum_wr_s2 = free_s2 ? {COUNT_W{1'b0}} : new_sum_s2[COUNT_W-1:0];

  assign sum_wr_en = ~sweep_done | dec_valid_s3;
  assign sum_wr_addr = sweep_done ? dec_handle_s3[CELL_IDX_W-1:SUM_LANE_W] :
      sweep[CELL_IDX_W-1:SUM_LANE_W];
  assign sum_wr_data = sweep_done ? sum_word_s3 : {SUM_WORD_W{1'b0}};

  // free request merge: decrement frees, then commit drops, then aborts
  cvy_buf_fifo #(
      .DEPTH(ZERO_DEPTH),
      .WIDTH(FREE_W)
  ) u_zero_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(zero_push_s2),
      .push_data({set_ncell_s2, set_handle_s2}),
      .pop(zero_pop),
      .out_valid(zero_valid),
      .out_data(zero_data)
  );

  assign ref_free_s3 = dec_valid_s3 & free_s3;
  assign zero_pop = zero_valid & ~ref_free_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_count <= {ZERO_CNT_W{1'b0}};
    end else if (zero_push_s2 && !zero_pop) begin
      zero_count <= zero_count + 1'b1;
    end else if (!zero_push_s2 && zero_pop) begin
      zero_count <= zero_count - 1'b1;
    end
  end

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
  assign abort_pop = ~ref_free_s3 & ~zero_valid;

  // an abort of zero cells has nothing to return
  assign req_valid = ref_free_s3 | zero_valid | (abort_valid & (abort_ncell != {NCELL_W{1'b0}}));
  assign req_handle = ref_free_s3 ? dec_handle_s3 : zero_valid ? zero_data[CELL_IDX_W-1:0] :
      abort_handle;
  assign req_ncell = ref_free_s3 ? ncell_s3 : zero_valid ? zero_data[CELL_IDX_W+:NCELL_W] :
      abort_ncell;

endmodule
