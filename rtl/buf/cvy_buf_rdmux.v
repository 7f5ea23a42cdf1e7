module cvy_buf_rdmux (
    clk,
    rst_n,
    egr_rd_req_valid,
    egr_rd_req_ready,
    egr_rd_req_cell,
    egr_rd_req_tag,
    buf_rd_rsp_valid,
    buf_rd_rsp_tag,
    buf_rd_rsp_data,
    buf_rd_rsp_next,
    mac_rd_req_valid,
    mac_rd_req_ready,
    mac_rd_req_cell,
    mac_rd_req_tag,
    buf_mac_rsp_valid,
    buf_mac_rsp_tag,
    buf_mac_rsp_data,
    buf_mac_rsp_next,
    mux_rd_req_valid,
    buf_rd_req_ready,
    mux_rd_req_cell,
    mux_rd_req_tag,
    buf_cell_rsp_valid,
    buf_cell_rsp_tag,
    buf_cell_rsp_data,
    buf_cell_rsp_next
);

  `include "cvy_defs.vh"

  // more than the buffer's read pipeline holds, so the limit never binds
  localparam ROUTE_DEPTH = 8;
  localparam ROUTE_PTR_W = 3;

  input wire clk;
  input wire rst_n;
  input wire egr_rd_req_valid;
  output wire egr_rd_req_ready;
  input wire [CELL_IDX_W-1:0] egr_rd_req_cell;
  input wire [RD_TAG_W-1:0] egr_rd_req_tag;
  output wire buf_rd_rsp_valid;
  output wire [RD_TAG_W-1:0] buf_rd_rsp_tag;
  output wire [CELL_W-1:0] buf_rd_rsp_data;
  output wire [CELL_IDX_W-1:0] buf_rd_rsp_next;
  input wire mac_rd_req_valid;
  output wire mac_rd_req_ready;
  input wire [CELL_IDX_W-1:0] mac_rd_req_cell;
  input wire [RD_TAG_W-1:0] mac_rd_req_tag;
  output wire buf_mac_rsp_valid;
  output wire [RD_TAG_W-1:0] buf_mac_rsp_tag;
  output wire [CELL_W-1:0] buf_mac_rsp_data;
  output wire [CELL_IDX_W-1:0] buf_mac_rsp_next;
  output wire mux_rd_req_valid;
  input wire buf_rd_req_ready;
  output wire [CELL_IDX_W-1:0] mux_rd_req_cell;
  output wire [RD_TAG_W-1:0] mux_rd_req_tag;
  input wire buf_cell_rsp_valid;
  input wire [RD_TAG_W-1:0] buf_cell_rsp_tag;
  input wire [CELL_W-1:0] buf_cell_rsp_data;
  input wire [CELL_IDX_W-1:0] buf_cell_rsp_next;

  // requester of each read in flight, oldest at the read pointer
  reg [ROUTE_DEPTH-1:0] route_mac;
  reg [ROUTE_PTR_W-1:0] route_wr_ptr;
  reg [ROUTE_PTR_W-1:0] route_rd_ptr;
  reg [ROUTE_PTR_W:0] route_count;
  wire route_full;
  wire route_head_mac;

  // grant: alternate when both wait, hold an offer the buffer has not taken
  reg hold_offer;
  reg held_mac;
  reg last_mac;
  wire pick_mac;
  wire grant_mac;
  wire push;

  assign route_full = (route_count == ROUTE_DEPTH[ROUTE_PTR_W:0]);
  assign pick_mac = mac_rd_req_valid & (~egr_rd_req_valid | ~last_mac);
  assign grant_mac = hold_offer ? held_mac : pick_mac;

  assign mux_rd_req_valid = (egr_rd_req_valid | mac_rd_req_valid) & ~route_full;
  assign mux_rd_req_cell = grant_mac ? mac_rd_req_cell : egr_rd_req_cell;
  assign mux_rd_req_tag = grant_mac ? mac_rd_req_tag : egr_rd_req_tag;
  assign egr_rd_req_ready = buf_rd_req_ready & ~route_full & ~grant_mac;
  assign mac_rd_req_ready = buf_rd_req_ready & ~route_full & grant_mac;
  assign push = mux_rd_req_valid & buf_rd_req_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_offer <= 1'b0;
      held_mac   <= 1'b0;
      last_mac   <= 1'b0;
    end else begin
      hold_offer <= mux_rd_req_valid & ~buf_rd_req_ready;
      held_mac   <= grant_mac;
      if (push) begin
        last_mac <= grant_mac;
      end
    end
  end

  // the buffer answers in request order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      route_wr_ptr <= {ROUTE_PTR_W{1'b0}};
      route_rd_ptr <= {ROUTE_PTR_W{1'b0}};
      route_count  <= {(ROUTE_PTR_W + 1) {1'b0}};
    end else begin
      if (push) begin
        route_wr_ptr <= route_wr_ptr + 1'b1;
      end
      if (buf_cell_rsp_valid) begin
        route_rd_ptr <= route_rd_ptr + 1'b1;
      end
      if (push & ~buf_cell_rsp_valid) begin
        route_count <= route_count + 1'b1;
      end else if (buf_cell_rsp_valid & ~push) begin
        route_count <= route_count - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (push) begin
      route_mac[route_wr_ptr] <= grant_mac;
    end
  end

  assign route_head_mac = route_mac[route_rd_ptr];

  // responses
  assign buf_rd_rsp_valid = buf_cell_rsp_valid & ~route_head_mac;
  assign buf_rd_rsp_tag = buf_cell_rsp_tag;
  assign buf_rd_rsp_data = buf_cell_rsp_data;
  assign buf_rd_rsp_next = buf_cell_rsp_next;
  assign buf_mac_rsp_valid = buf_cell_rsp_valid & route_head_mac;
  assign buf_mac_rsp_tag = buf_cell_rsp_tag;
  assign buf_mac_rsp_data = buf_cell_rsp_data;
  assign buf_mac_rsp_next = buf_cell_rsp_next;

endmodule
