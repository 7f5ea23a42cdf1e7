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
    alloc_chain,
    alloc_source,
    buf_mac_rsp_valid,
    buf_mac_rsp_tag,
    arrive_valid,
    arrive_data,
    take_valid,
    take_lane,
    rd_lane_s5,
    fresh_s6,
    ref_s6,
    window_ok_s6,
    mac_cand_valid,
    mac_cand_chan,
    mac_cand_tag,
    mac_cand_fresh,
    mac_cand_use,
    mac_cand_next
);

  `include "cvy_defs.vh"

  localparam NUM_LANE = 20;
  localparam LANE_W = 5;
  localparam POS_W = 6;
  localparam DIFF_W = 33;
  localparam HALF_W = 16;
  localparam INFO_W = TAG_W + 2 + POS_W + FRESH_LEN_W + FRESH_BITS_W + WINDOW_W;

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
  input wire alloc_chain;
  input wire [LANE_W-1:0] alloc_source;
  input wire buf_mac_rsp_valid;
  input wire [RD_TAG_W-1:0] buf_mac_rsp_tag;
  input wire arrive_valid;
  input wire [CELL_W-1:0] arrive_data;
  output wire take_valid;
  output wire [LANE_W-1:0] take_lane;
  input wire [LANE_W-1:0] rd_lane_s5;
  output wire [FRESH_W-1:0] fresh_s6;
  output wire [FRESH_W-1:0] ref_s6;
  output wire window_ok_s6;
  output reg mac_cand_valid;
  output reg [CHAN_W-1:0] mac_cand_chan;
  output reg [TAG_W-1:0] mac_cand_tag;
  output reg [FRESH_W-1:0] mac_cand_fresh;
  output reg mac_cand_use;
  output reg [FRESH_W-1:0] mac_cand_next;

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

  integer index;

  // Per-lane reference. A chained lane waits for the value that its source
  // lane passes on, and a lane whose cells are in before that is held with
  // its freshness bytes in the part RAM.
  reg [NUM_LANE-1:0] ref_wait;
  reg [NUM_LANE-1:0] held;
  reg [NUM_LANE-1:0] next_ready;
  reg [LANE_W-1:0] source[0:NUM_LANE-1];
  reg [FRESH_W-1:0] lane_ref[0:NUM_LANE-1];
  reg [FRESH_W-1:0] next_value[0:NUM_LANE-1];
  reg valid_c8;
  reg [LANE_W-1:0] lane_c8;
  wire source_now;
  wire source_known;
  wire [FRESH_W-1:0] source_value;

  // c0: lane of a cell response, or else the lowest held lane with its
  // reference, which includes every lane that reads no cell
  wire [NUM_LANE-1:0] start_ready;
  reg [LANE_W-1:0] start_lane;
  wire start_valid;
  wire inject_c0;
  wire read_c0;
  wire [LANE_W-1:0] lane_c0;
  reg inject_c1;
  reg [LANE_W-1:0] lane_c1;
  reg second_c1;

  assign start_ready = held & ~ref_wait;
  assign start_valid = |start_ready;

  always @(*) begin
    start_lane = {LANE_W{1'b0}};
    for (index = NUM_LANE - 1; index >= 0; index = index - 1) begin
      if (start_ready[index]) begin
        start_lane = index[LANE_W-1:0];
      end
    end
  end

  assign inject_c0 = start_valid & ~buf_mac_rsp_valid;
  assign read_c0   = buf_mac_rsp_valid | start_valid;
  assign lane_c0   = buf_mac_rsp_valid ? buf_mac_rsp_tag[RD_TAG_W-1:1] : start_lane;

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
  wire [WINDOW_W-1:0] cell_raw_c1;
  wire [WINDOW_W-1:0] raw_c1;
  wire part_wr_c1;
  wire final_c1;
  wire wait_c1;
  wire park_c1;
  wire start_c1;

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
        alloc_window
      })
  );

  assign {
    tag_c1,
    error_c1,
    two_cells_c1,
    payload_len_c1,
    fresh_len_c1,
    fresh_bits_c1,
    window_c1
  } = info_c1;

  // freshness bytes that the first cell of a two-cell PDU holds, or all
  // four of a held lane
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
      assign cell_raw_c1[8*k+:8] = in_cell ? arrive_data[{position[4:0], 3'b000}+:8] :
          second_c1 ? part_c1[8*k+:8] : 8'h00;
    end
  endgenerate

  // A lane still without its reference when its last cell arrives is
  // parked and started again later. Its reference is read here, so a value
  // that arrives in this cycle parks the lane as well.
  assign final_c1 = arrive_valid & (second_c1 | ~two_cells_c1);
  assign wait_c1 = ref_wait[lane_c1];
  assign park_c1 = final_c1 & wait_c1;
  assign start_c1 = inject_c1 | (final_c1 & ~wait_c1);
  assign part_wr_c1 = (arrive_valid & ~second_c1 & two_cells_c1) | park_c1;
  assign raw_c1 = inject_c1 ? part_c1 : cell_raw_c1;
  assign ref_c1 = lane_ref[lane_c1];

  reg valid_c2;
  reg [LANE_W-1:0] lane_c2;
  reg [TAG_W-1:0] tag_c2;
  reg error_c2;
  reg [FRESH_LEN_W-1:0] fresh_len_c2;
  reg [FRESH_BITS_W-1:0] fresh_bits_c2;
  reg [WINDOW_W-1:0] window_c2;
  reg [FRESH_W-1:0] ref_c2;
  reg [WINDOW_W-1:0] raw_c2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c2 <= 1'b0;
    end else begin
      valid_c2 <= start_c1;
    end
  end

  always @(posedge clk) begin
    lane_c2       <= lane_c1;
    tag_c2        <= tag_c1;
    error_c2      <= error_c1;
    fresh_len_c2  <= fresh_len_c1;
    fresh_bits_c2 <= fresh_bits_c1;
    window_c2     <= window_c1;
    ref_c2        <= ref_c1;
    raw_c2        <= raw_c1;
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
    ref_high_up_c3 <= ref_c2[FRESH_W-1:WINDOW_W] + 1'b1;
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
  reg [FRESH_W-1:0] ref_c4;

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
    ref_c4           <= ref_c3;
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
  reg [FRESH_W-1:0] ref_c5;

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
    ref_c5         <= ref_c4;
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
  reg [FRESH_W-1:0] ref_c6;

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
    ref_c6 <= ref_c5;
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
  reg [FRESH_W-1:0] ref_c7;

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
    ref_c7    <= ref_c6;
  end

  // c7: window check; the candidate goes out and to its lane
  wire window_ok_c7;

  assign window_ok_c7 = (diff_c7 <= {1'b0, window_c7});
  assign take_valid = valid_c7;
  assign take_lane = lane_c7;

  cvy_ram_tp #(
      .DEPTH(NUM_LANE),
      .WIDTH(2 * FRESH_W + 1)
  ) u_result (
      .clk(clk),
      .rd_en(1'b1),
      .rd_addr(rd_lane_s5),
      .rd_data({fresh_s6, ref_s6, window_ok_s6}),
      .wr_en(valid_c7),
      .wr_addr(lane_c7),
      .wr_data({fresh_c7, ref_c7, window_ok_c7})
  );

  // c8: candidate out, and the value for the route's next PDU
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_cand_valid <= 1'b0;
      valid_c8 <= 1'b0;
    end else begin
      mac_cand_valid <= valid_c7;
      valid_c8 <= valid_c7;
    end
  end

  always @(posedge clk) begin
    lane_c8        <= lane_c7;
    mac_cand_chan  <= lane_chan(lane_c7);
    mac_cand_tag   <= tag_c7;
    mac_cand_fresh <= error_c7 ? {FRESH_W{1'b0}} : fresh_c7;
    mac_cand_use   <= ~error_c7 & window_ok_c7;
    mac_cand_next  <= (~error_c7 & window_ok_c7) ? fresh_c7 : ref_c7;
  end

  // A chained lane takes its source's value at allocation if it is known
  // by then, and otherwise in the cycle the source's candidate goes out.
  assign source_now   = valid_c8 & (lane_c8 == alloc_source);
  assign source_known = next_ready[alloc_source] | source_now;
  assign source_value = source_now ? mac_cand_next : next_value[alloc_source];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_wait <= {NUM_LANE{1'b0}};
      held <= {NUM_LANE{1'b0}};
      next_ready <= {NUM_LANE{1'b0}};
    end else begin
      for (index = 0; index < NUM_LANE; index = index + 1) begin
        if (alloc_valid && (alloc_lane == index[LANE_W-1:0])) begin
          ref_wait[index] <= alloc_chain & ~source_known;
          held[index] <= alloc_error;
          next_ready[index] <= 1'b0;
        end else begin
          if (valid_c8 && (source[index] == lane_c8)) begin
            ref_wait[index] <= 1'b0;
          end
          if (park_c1 && (lane_c1 == index[LANE_W-1:0])) begin
            held[index] <= 1'b1;
          end
          if (inject_c0 && (start_lane == index[LANE_W-1:0])) begin
            held[index] <= 1'b0;
          end
          if (valid_c8 && (lane_c8 == index[LANE_W-1:0])) begin
            next_ready[index] <= 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (index = 0; index < NUM_LANE; index = index + 1) begin
      if (alloc_valid && (alloc_lane == index[LANE_W-1:0])) begin
        source[index]   <= alloc_source;
        lane_ref[index] <= alloc_chain ? source_value : alloc_ref;
      end else if (ref_wait[index] && valid_c8 && (source[index] == lane_c8)) begin
        lane_ref[index] <= mac_cand_next;
      end
      if (valid_c8 && (lane_c8 == index[LANE_W-1:0])) begin
        next_value[index] <= mac_cand_next;
      end
    end
  end

endmodule
