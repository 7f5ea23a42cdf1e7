module cvy_mac_cand (
    clk,
    rst_n,
    alloc_valid,
    alloc_lane,
    alloc_tag,
    alloc_error,
    alloc_two_cells,
    alloc_payload_len,
    alloc_fresh_len,
    alloc_fresh_bits,
    alloc_window,
    alloc_ref,
    buf_mac_rsp_valid,
    buf_mac_rsp_tag,
    arrive_valid,
    arrive_data,
    take_valid,
    take_lane,
    rd_lane_s5,
    fresh_s6,
    window_ok_s6,
    mac_cand_valid,
    mac_cand_chan,
    mac_cand_tag,
    mac_cand_fresh,
    mac_cand_use
);

  `include "cvy_defs.vh"

  localparam NUM_LANE = 20;
  localparam LANE_W = 5;
  localparam POS_W = 6;
  localparam DIFF_W = 33;
  localparam HALF_W = 16;
  localparam FIFO_DEPTH = 32;
  localparam INFO_W = TAG_W + 2 + POS_W + FRESH_LEN_W + FRESH_BITS_W + 2 * WINDOW_W + FRESH_W;

  input wire clk;
  input wire rst_n;
  input wire alloc_valid;
  input wire [LANE_W-1:0] alloc_lane;
  input wire [TAG_W-1:0] alloc_tag;
  input wire alloc_error;
  input wire alloc_two_cells;
  input wire [POS_W-1:0] alloc_payload_len;
  input wire [FRESH_LEN_W-1:0] alloc_fresh_len;
  input wire [FRESH_BITS_W-1:0] alloc_fresh_bits;
  input wire [WINDOW_W-1:0] alloc_window;
  input wire [FRESH_W-1:0] alloc_ref;
  input wire buf_mac_rsp_valid;
  input wire [RD_TAG_W-1:0] buf_mac_rsp_tag;
  input wire arrive_valid;
  input wire [CELL_W-1:0] arrive_data;
  output wire take_valid;
  output wire [LANE_W-1:0] take_lane;
  input wire [LANE_W-1:0] rd_lane_s5;
  output wire [FRESH_W-1:0] fresh_s6;
  output wire window_ok_s6;
  output reg mac_cand_valid;
  output reg [CHAN_W-1:0] mac_cand_chan;
  output reg [TAG_W-1:0] mac_cand_tag;
  output reg [FRESH_W-1:0] mac_cand_fresh;
  output reg mac_cand_use;

  function [CHAN_W-1:0] lane_chan;
    input [LANE_W-1:0] lane;
    begin
      case (lane)
        5'd0, 5'd5, 5'd10, 5'd15: lane_chan = 3'd0;
        5'd1, 5'd6, 5'd11, 5'd16: lane_chan = 3'd1;
        5'd2, 5'd7, 5'd12, 5'd17: lane_chan = 3'd2;
        5'd3, 5'd8, 5'd13, 5'd18: lane_chan = 3'd3;
        default: lane_chan = 3'd4;
      endcase
    end
  endfunction

  // c0: lane of a cell response, or else of a PDU that reads no cell
  wire error_pop_valid;
  wire [LANE_W-1:0] error_pop_lane;
  wire inject_c0;
  wire read_c0;
  wire [LANE_W-1:0] lane_c0;
  reg inject_c1;
  reg [LANE_W-1:0] lane_c1;
  reg second_c1;

  cvy_mac_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(LANE_W)
  ) u_error_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(alloc_valid & alloc_error),
      .push_data(alloc_lane),
      .pop(inject_c0),
      .pop_valid(error_pop_valid),
      .pop_data(error_pop_lane)
  );

  assign inject_c0 = error_pop_valid & ~buf_mac_rsp_valid;
  assign read_c0   = buf_mac_rsp_valid | error_pop_valid;
  assign lane_c0   = buf_mac_rsp_valid ? buf_mac_rsp_tag[RD_TAG_W-1:1] : error_pop_lane;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_c1 <= 1'b0;
    end else begin
      inject_c1 <= inject_c0;
    end
  end

  always @(posedge clk) begin
    lane_c1   <= lane_c0;
    second_c1 <= buf_mac_rsp_tag[0];
  end

  // lane records, a copy of the fields the candidate needs
  wire [INFO_W-1:0] info_c1;
  wire [WINDOW_W-1:0] part_c1;
  wire [TAG_W-1:0] tag_c1;
  wire error_c1;
  wire two_cells_c1;
  wire [POS_W-1:0] payload_len_c1;
  wire [FRESH_LEN_W-1:0] fresh_len_c1;
  wire [FRESH_BITS_W-1:0] fresh_bits_c1;
  wire [WINDOW_W-1:0] window_c1;
  wire [FRESH_W-1:0] ref_c1;
  wire [WINDOW_W-1:0] ref_high_up_c1;
  wire [WINDOW_W-1:0] raw_c1;
  wire part_wr_c1;
  wire final_c1;

  cvy_ram_tp #(
      .DEPTH(NUM_LANE),
      .WIDTH(INFO_W)
  ) u_info (
      .clk(clk),
      .rd_en(read_c0),
      .rd_addr(lane_c0),
      .rd_data(info_c1),
      .wr_en(alloc_valid),
      .wr_addr(alloc_lane),
      .wr_data({
        alloc_tag,
        alloc_error,
        alloc_two_cells,
        alloc_payload_len,
        alloc_fresh_len,
        alloc_fresh_bits,
        alloc_window,
        alloc_ref,
        alloc_ref[FRESH_W-1:WINDOW_W] + 1'b1
      })
  );

  assign {
    tag_c1,
    error_c1,
    two_cells_c1,
    payload_len_c1,
    fresh_len_c1,
    fresh_bits_c1,
    window_c1,
    ref_c1,
    ref_high_up_c1
  } = info_c1;

  // freshness bytes that the first cell of a two-cell PDU holds
  cvy_ram_tp #(
      .DEPTH(NUM_LANE),
      .WIDTH(WINDOW_W)
  ) u_part (
      .clk(clk),
      .rd_en(read_c0),
      .rd_addr(lane_c0),
      .rd_data(part_c1),
      .wr_en(part_wr_c1),
      .wr_addr(lane_c1),
      .wr_data(raw_c1)
  );

  // c1: the four bytes from the payload end, byte k at bits [8k +: 8]
  genvar k;

  generate
    for (k = 0; k < 4; k = k + 1) begin : g_raw
      wire [POS_W:0] position;
      wire in_cell;

      assign position = {1'b0, payload_len_c1} + k;
      assign in_cell = (position[POS_W:5] == {1'b0, second_c1});
      assign raw_c1[8*k+:8] = in_cell ? arrive_data[{position[4:0], 3'b000}+:8] :
          second_c1 ? part_c1[8*k+:8] : 8'h00;
    end
  endgenerate

  assign part_wr_c1 = arrive_valid & ~second_c1 & two_cells_c1;
  assign final_c1   = inject_c1 | (arrive_valid & (second_c1 | ~two_cells_c1));

  reg valid_c2;
  reg [LANE_W-1:0] lane_c2;
  reg [TAG_W-1:0] tag_c2;
  reg error_c2;
  reg [FRESH_LEN_W-1:0] fresh_len_c2;
  reg [FRESH_BITS_W-1:0] fresh_bits_c2;
  reg [WINDOW_W-1:0] window_c2;
  reg [FRESH_W-1:0] ref_c2;
  reg [WINDOW_W-1:0] ref_high_up_c2;
  reg [WINDOW_W-1:0] raw_c2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c2 <= 1'b0;
    end else begin
      valid_c2 <= final_c1;
    end
  end

  always @(posedge clk) begin
    lane_c2        <= lane_c1;
    tag_c2         <= tag_c1;
    error_c2       <= error_c1;
    fresh_len_c2   <= fresh_len_c1;
    fresh_bits_c2  <= fresh_bits_c1;
    window_c2      <= window_c1;
    ref_c2         <= ref_c1;
    ref_high_up_c2 <= ref_high_up_c1;
    raw_c2         <= raw_c1;
  end

  // c2: received bits under the reference's low word
  wire [WINDOW_W-1:0] fresh_be_c2;
  wire [WINDOW_W-1:0] fresh_value_c2;
  wire [WINDOW_W-1:0] fresh_mask_c2;
  reg valid_c3;
  reg [LANE_W-1:0] lane_c3;
  reg [TAG_W-1:0] tag_c3;
  reg error_c3;
  reg [WINDOW_W-1:0] window_c3;
  reg [FRESH_W-1:0] ref_c3;
  reg [WINDOW_W-1:0] ref_high_up_c3;
  reg [DIFF_W-1:0] period_c3;
  reg [WINDOW_W-1:0] cand_low_c3;

  assign fresh_be_c2 = {raw_c2[7:0], raw_c2[15:8], raw_c2[23:16], raw_c2[31:24]};
  assign fresh_value_c2 = fresh_be_c2 >> {3'd4 - fresh_len_c2, 3'b000};
  assign fresh_mask_c2 = ~({WINDOW_W{1'b1}} << fresh_bits_c2);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c3 <= 1'b0;
    end else begin
      valid_c3 <= valid_c2;
    end
  end

  always @(posedge clk) begin
    lane_c3        <= lane_c2;
    tag_c3         <= tag_c2;
    error_c3       <= error_c2;
    window_c3      <= window_c2;
    ref_c3         <= ref_c2;
    ref_high_up_c3 <= ref_high_up_c2;
    period_c3      <= {{(DIFF_W - 1) {1'b0}}, 1'b1} << fresh_bits_c2;
    cand_low_c3    <= (ref_c2[WINDOW_W-1:0] & ~fresh_mask_c2) | (fresh_value_c2 & fresh_mask_c2);
  end

  // The high words of the candidate and the reference are equal, so only
  // the low words are added. Every sum is split into halves over two
  // stages, because a 33-bit ripple sum does not fit in one cycle.

  // c3: low halves of candidate minus reference and candidate plus period
  reg valid_c4;
  reg [LANE_W-1:0] lane_c4;
  reg [TAG_W-1:0] tag_c4;
  reg error_c4;
  reg [WINDOW_W-1:0] window_c4;
  reg [WINDOW_W-1:0] ref_high_c4;
  reg [WINDOW_W-1:0] ref_high_up_c4;
  reg [HALF_W-1:0] ref_upper_c4;
  reg [DIFF_W-1:0] period_c4;
  reg [WINDOW_W-1:0] cand_low_c4;
  reg [HALF_W:0] delta_lower_c4;
  reg [HALF_W:0] cand_up_lower_c4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c4 <= 1'b0;
    end else begin
      valid_c4 <= valid_c3;
    end
  end

  always @(posedge clk) begin
    lane_c4          <= lane_c3;
    tag_c4           <= tag_c3;
    error_c4         <= error_c3;
    window_c4        <= window_c3;
    ref_high_c4      <= ref_c3[FRESH_W-1:WINDOW_W];
    ref_high_up_c4   <= ref_high_up_c3;
    ref_upper_c4     <= ref_c3[WINDOW_W-1:HALF_W];
    period_c4        <= period_c3;
    cand_low_c4      <= cand_low_c3;
    delta_lower_c4   <= {1'b0, cand_low_c3[HALF_W-1:0]} - {1'b0, ref_c3[HALF_W-1:0]};
    cand_up_lower_c4 <= {1'b0, cand_low_c3[HALF_W-1:0]} + {1'b0, period_c3[HALF_W-1:0]};
  end

  // c4: upper halves, with the lower halves' borrow and carry
  wire [HALF_W:0] delta_upper_c4;
  wire [HALF_W:0] cand_up_upper_c4;
  reg valid_c5;
  reg [LANE_W-1:0] lane_c5;
  reg [TAG_W-1:0] tag_c5;
  reg error_c5;
  reg [WINDOW_W-1:0] window_c5;
  reg [WINDOW_W-1:0] ref_high_c5;
  reg [WINDOW_W-1:0] ref_high_up_c5;
  reg [DIFF_W-1:0] period_c5;
  reg [WINDOW_W-1:0] cand_low_c5;
  reg [DIFF_W-1:0] delta_c5;
  reg [DIFF_W-1:0] cand_up_c5;

  assign delta_upper_c4 = {1'b0, cand_low_c4[WINDOW_W-1:HALF_W]} - {1'b0, ref_upper_c4} -
      {{HALF_W{1'b0}}, delta_lower_c4[HALF_W]};
  assign cand_up_upper_c4 = {1'b0, cand_low_c4[WINDOW_W-1:HALF_W]} + period_c4[DIFF_W-1:HALF_W] +
      {{HALF_W{1'b0}}, cand_up_lower_c4[HALF_W]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c5 <= 1'b0;
    end else begin
      valid_c5 <= valid_c4;
    end
  end

  always @(posedge clk) begin
    lane_c5        <= lane_c4;
    tag_c5         <= tag_c4;
    error_c5       <= error_c4;
    window_c5      <= window_c4;
    ref_high_c5    <= ref_high_c4;
    ref_high_up_c5 <= ref_high_up_c4;
    period_c5      <= period_c4;
    cand_low_c5    <= cand_low_c4;
    delta_c5       <= {delta_upper_c4, delta_lower_c4[HALF_W-1:0]};
    cand_up_c5     <= {cand_up_upper_c4, cand_up_lower_c4[HALF_W-1:0]};
  end

  // c5: a candidate at or below the reference moves up one period; its
  // distance by halves, the upper half for either carry
  reg valid_c6;
  reg [LANE_W-1:0] lane_c6;
  reg [TAG_W-1:0] tag_c6;
  reg error_c6;
  reg [WINDOW_W-1:0] window_c6;
  reg not_above_c6;
  reg [FRESH_W-1:0] cand_c6;
  reg [FRESH_W-1:0] cand_up_c6;
  reg [HALF_W:0] delta_up_upper0_c6;
  reg [HALF_W:0] delta_up_upper1_c6;
  reg [DIFF_W-1:0] delta_c6;
  reg [HALF_W:0] delta_up_lower_c6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c6 <= 1'b0;
    end else begin
      valid_c6 <= valid_c5;
    end
  end

  always @(posedge clk) begin
    lane_c6 <= lane_c5;
    tag_c6 <= tag_c5;
    error_c6 <= error_c5;
    window_c6 <= window_c5;
    not_above_c6 <= delta_c5[DIFF_W-1] | (delta_c5 == {DIFF_W{1'b0}});
    cand_c6 <= {ref_high_c5, cand_low_c5};
    cand_up_c6 <= {cand_up_c5[WINDOW_W] ? ref_high_up_c5 : ref_high_c5, cand_up_c5[WINDOW_W-1:0]};
    delta_up_upper0_c6 <= delta_c5[DIFF_W-1:HALF_W] + period_c5[DIFF_W-1:HALF_W];
    delta_up_upper1_c6 <= delta_c5[DIFF_W-1:HALF_W] + period_c5[DIFF_W-1:HALF_W] + 1'b1;
    delta_c6 <= delta_c5;
    delta_up_lower_c6 <= {1'b0, delta_c5[HALF_W-1:0]} + {1'b0, period_c5[HALF_W-1:0]};
  end

  // c6: upper half of the distance by the carry, full freshness value
  wire [HALF_W:0] delta_up_upper_c6;
  reg valid_c7;
  reg [LANE_W-1:0] lane_c7;
  reg [TAG_W-1:0] tag_c7;
  reg error_c7;
  reg [WINDOW_W-1:0] window_c7;
  reg [FRESH_W-1:0] fresh_c7;
  reg [DIFF_W-1:0] diff_c7;

  assign delta_up_upper_c6 = delta_up_lower_c6[HALF_W] ? delta_up_upper1_c6 : delta_up_upper0_c6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c7 <= 1'b0;
    end else begin
      valid_c7 <= valid_c6;
    end
  end

  always @(posedge clk) begin
    lane_c7   <= lane_c6;
    tag_c7    <= tag_c6;
    error_c7  <= error_c6;
    window_c7 <= window_c6;
    fresh_c7  <= not_above_c6 ? cand_up_c6 : cand_c6;
    diff_c7   <= not_above_c6 ? {delta_up_upper_c6, delta_up_lower_c6[HALF_W-1:0]} : delta_c6;
  end

  // c7: window check; the candidate goes out and to its lane
  wire window_ok_c7;

  assign window_ok_c7 = (diff_c7 <= {1'b0, window_c7});
  assign take_valid = valid_c7;
  assign take_lane = lane_c7;

  cvy_ram_tp #(
      .DEPTH(NUM_LANE),
      .WIDTH(FRESH_W + 1)
  ) u_result (
      .clk(clk),
      .rd_en(1'b1),
      .rd_addr(rd_lane_s5),
      .rd_data({fresh_s6, window_ok_s6}),
      .wr_en(valid_c7),
      .wr_addr(lane_c7),
      .wr_data({fresh_c7, window_ok_c7})
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_cand_valid <= 1'b0;
    end else begin
      mac_cand_valid <= valid_c7;
    end
  end

  always @(posedge clk) begin
    mac_cand_chan  <= lane_chan(lane_c7);
    mac_cand_tag   <= tag_c7;
    mac_cand_fresh <= error_c7 ? {FRESH_W{1'b0}} : fresh_c7;
    mac_cand_use   <= ~error_c7 & window_ok_c7;
  end

endmodule
