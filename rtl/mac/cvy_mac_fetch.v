module cvy_mac_fetch (
    clk,
    rst_n,
    first_valid,
    first_cell,
    first_lane,
    lane_two_cells,
    rd_lane_s1,
    cell0_s2,
    cell1_s2,
    arrive_valid,
    arrive_lane,
    arrive_second,
    arrive_data,
    mac_rd_req_valid,
    mac_rd_req_ready,
    mac_rd_req_cell,
    mac_rd_req_tag,
    buf_mac_rsp_valid,
    buf_mac_rsp_tag,
    buf_mac_rsp_data,
    buf_mac_rsp_next
);

  `include "cvy_defs.vh"

  localparam NUM_LANE = 20;
  localparam LANE_W = 5;
  localparam LANE_SPAN = 1 << LANE_W;
  localparam FETCH_W = CELL_IDX_W + RD_TAG_W;
  localparam FIFO_DEPTH = 32;

  input wire clk;
  input wire rst_n;
  input wire first_valid;
  input wire [CELL_IDX_W-1:0] first_cell;
  input wire [LANE_W-1:0] first_lane;
  input wire [LANE_SPAN-1:0] lane_two_cells;
  input wire [LANE_W-1:0] rd_lane_s1;
  output wire [CELL_W-1:0] cell0_s2;
  output wire [CELL_W-1:0] cell1_s2;
  output wire arrive_valid;
  output wire [LANE_W-1:0] arrive_lane;
  output wire arrive_second;
  output wire [CELL_W-1:0] arrive_data;
  output wire mac_rd_req_valid;
  input wire mac_rd_req_ready;
  output wire [CELL_IDX_W-1:0] mac_rd_req_cell;
  output wire [RD_TAG_W-1:0] mac_rd_req_tag;
  input wire buf_mac_rsp_valid;
  input wire [RD_TAG_W-1:0] buf_mac_rsp_tag;
  input wire [CELL_W-1:0] buf_mac_rsp_data;
  input wire [CELL_IDX_W-1:0] buf_mac_rsp_next;

  // links of second cells go ahead of first cells
  wire first_pop_valid;
  wire [FETCH_W-1:0] first_pop_data;
  wire link_pop_valid;
  wire [FETCH_W-1:0] link_pop_data;
  wire link_push;
  reg hold_first;
  wire take_link;
  reg rsp_valid_f1;
  reg [RD_TAG_W-1:0] rsp_tag_f1;
  reg [CELL_W-1:0] rsp_data_f1;
  reg [CELL_IDX_W-1:0] rsp_next_f1;
  wire [LANE_W-1:0] rsp_lane_f1;
  wire rsp_second_f1;

  cvy_mac_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(FETCH_W)
  ) u_first_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(first_valid),
      .push_data({first_cell, first_lane, 1'b0}),
      .pop(mac_rd_req_ready & ~take_link),
      .pop_valid(first_pop_valid),
      .pop_data(first_pop_data)
  );

  cvy_mac_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(FETCH_W)
  ) u_link_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(link_push),
      .push_data({rsp_next_f1, rsp_lane_f1, 1'b1}),
      .pop(mac_rd_req_ready & take_link),
      .pop_valid(link_pop_valid),
      .pop_data(link_pop_data)
  );

  // a first-cell request on offer stays there until it is taken
  assign take_link = link_pop_valid & ~hold_first;
  assign mac_rd_req_valid = link_pop_valid | first_pop_valid;
  assign {mac_rd_req_cell, mac_rd_req_tag} = take_link ? link_pop_data : first_pop_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_first <= 1'b0;
    end else begin
      hold_first <= first_pop_valid & ~take_link & ~mac_rd_req_ready;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_f1 <= 1'b0;
    end else begin
      rsp_valid_f1 <= buf_mac_rsp_valid;
    end
  end

  always @(posedge clk) begin
    rsp_tag_f1  <= buf_mac_rsp_tag;
    rsp_data_f1 <= buf_mac_rsp_data;
    rsp_next_f1 <= buf_mac_rsp_next;
  end

  assign rsp_lane_f1 = rsp_tag_f1[RD_TAG_W-1:1];
  assign rsp_second_f1 = rsp_tag_f1[0];
  assign link_push = rsp_valid_f1 & ~rsp_second_f1 & lane_two_cells[rsp_lane_f1];

  // cells by lane
  cvy_ram_tp #(
      .DEPTH(NUM_LANE),
      .WIDTH(CELL_W)
  ) u_cell0 (
      .clk(clk),
      .rd_en(1'b1),
      .rd_addr(rd_lane_s1),
      .rd_data(cell0_s2),
      .wr_en(rsp_valid_f1 & ~rsp_second_f1),
      .wr_addr(rsp_lane_f1),
      .wr_data(rsp_data_f1)
  );

  cvy_ram_tp #(
      .DEPTH(NUM_LANE),
      .WIDTH(CELL_W)
  ) u_cell1 (
      .clk(clk),
      .rd_en(1'b1),
      .rd_addr(rd_lane_s1),
      .rd_data(cell1_s2),
      .wr_en(rsp_valid_f1 & rsp_second_f1),
      .wr_addr(rsp_lane_f1),
      .wr_data(rsp_data_f1)
  );

  assign arrive_valid  = rsp_valid_f1;
  assign arrive_lane   = rsp_lane_f1;
  assign arrive_second = rsp_second_f1;
  assign arrive_data   = rsp_data_f1;

endmodule
