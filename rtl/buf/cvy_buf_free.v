module cvy_buf_free (
    clk,
    rst_n,
    init_done,
    req_valid,
    req_handle,
    req_ncell,
    link_wr_valid,
    link_wr_cell,
    link_wr_next,
    free_valid,
    free_cell,
    free_pop,
    free_count
);

  `include "cvy_defs.vh"

  localparam REQ_W = NCELL_W + CELL_IDX_W;
  localparam LINK_LANES = 16;

  input wire clk;
  input wire rst_n;
  output reg init_done;
  input wire req_valid;
  input wire [CELL_IDX_W-1:0] req_handle;
  input wire [NCELL_W-1:0] req_ncell;
  input wire link_wr_valid;
  input wire [CELL_IDX_W-1:0] link_wr_cell;
  input wire [CELL_IDX_W-1:0] link_wr_next;
  output wire free_valid;
  output wire [CELL_IDX_W-1:0] free_cell;
  input wire free_pop;
  output reg [CELL_IDX_W:0] free_count;

  reg [CELL_IDX_W:0] sweep;
  wire sweep_done;
  wire sweep_push;

  wire head_valid;
  wire [REQ_W-1:0] head_data;
  wire [NCELL_W-1:0] head_ncell;
  wire [CELL_IDX_W-1:0] head_handle;
  wire head_pop;

  reg walk_busy;
  reg [NCELL_W-1:0] walk_left;
  wire walk_push;
  wire [CELL_IDX_W-1:0] walk_cell;
  wire [NCELL_W-1:0] walk_left_next;
  wire [CELL_IDX_W-1:0] link_rd_data;

  reg list_push;
  reg [CELL_IDX_W-1:0] list_cell;
  wire list_valid;
  wire list_pop;
  reg list_popped;

  // initialization sweep
  assign sweep_done = sweep[CELL_IDX_W];
  assign sweep_push = ~sweep_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep <= {(CELL_IDX_W + 1) {1'b0}};
      init_done <= 1'b0;
    end else begin
      if (sweep_push) begin
        sweep <= sweep + 1'b1;
      end
      if (sweep_done && list_valid) begin
        init_done <= 1'b1;
      end
    end
  end

  // free requests; every entry is a distinct frame that still holds its
  // cells, so a queue of NUM_CELL entries cannot overflow
  cvy_buf_fifo #(
      .DEPTH(NUM_CELL),
      .WIDTH(REQ_W)
  ) u_req_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(req_valid),
      .push_data({req_ncell, req_handle}),
      .pop(head_pop),
      .out_valid(head_valid),
      .out_data(head_data)
  );

  assign head_ncell = head_data[CELL_IDX_W+:NCELL_W];
  assign head_handle = head_data[CELL_IDX_W-1:0];

  // chain walk, one cell per cycle; the link read for a cell is issued in
  // the cycle that cell is returned and names the next cell one cycle later
  assign head_pop = sweep_done & ~walk_busy;
  assign walk_push = walk_busy | (head_valid & head_pop);
  assign walk_cell = walk_busy ? link_rd_data : head_handle;
  assign walk_left_next = walk_busy ? walk_left - 1'b1 : head_ncell - 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_busy <= 1'b0;
      walk_left <= {NCELL_W{1'b0}};
    end else if (walk_push) begin
      walk_busy <= (walk_left_next != {NCELL_W{1'b0}});
      walk_left <= walk_left_next;
    end
  end

  cvy_ram_tp_packed #(
      .DEPTH(NUM_CELL),
      .WIDTH(CELL_IDX_W),
      .LANES(LINK_LANES)
  ) u_link_ram (
      .clk(clk),
      .rd_en(walk_push),
      .rd_addr(walk_cell),
      .rd_data(link_rd_data),
      .wr_en(link_wr_valid),
      .wr_addr(link_wr_cell),
      .wr_data(link_wr_next)
  );

  // free list
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_push <= 1'b0;
    end else begin
      list_push <= sweep_push | walk_push;
    end
  end

  always @(posedge clk) begin
    list_cell <= sweep_push ? sweep[CELL_IDX_W-1:0] : walk_cell;
  end

  cvy_buf_fifo #(
      .DEPTH(NUM_CELL),
      .WIDTH(CELL_IDX_W)
  ) u_list_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(list_push),
      .push_data(list_cell),
      .pop(list_pop),
      .out_valid(list_valid),
      .out_data(free_cell)
  );

  assign free_valid = list_valid & init_done;
  assign list_pop   = free_pop & free_valid;

  // free cell count
  //
  // A pop is counted one cycle late, from a register, because the pop strobe
  // arrives late in the cycle from the ingress port.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_popped <= 1'b0;
      free_count  <= {(CELL_IDX_W + 1) {1'b0}};
    end else begin
      list_popped <= list_pop;
      if (list_push && !list_popped) begin
        free_count <= free_count + 1'b1;
      end else if (!list_push && list_popped) begin
        free_count <= free_count - 1'b1;
      end
    end
  end

endmodule
