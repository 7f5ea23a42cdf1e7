module cvy_ing_res (
    clk,
    rst_n,
    pop_req,
    pop_grant,
    pop_empty,
    buf_free_valid,
    ing_free_pop,
    wr_req,
    wr_done,
    wr_cell,
    wr_data,
    wr_next,
    ing_cell_wr_valid,
    ing_cell_wr_ready,
    ing_cell_wr_cell,
    ing_cell_wr_data,
    ing_cell_wr_next,
    desc_req,
    desc_grant,
    desc_handle,
    desc_data,
    ing_desc_wr_valid,
    ing_desc_wr_handle,
    ing_desc_wr_data,
    abort_req,
    abort_grant,
    abort_handle,
    abort_ncell,
    ing_abort_valid,
    ing_abort_ready,
    ing_abort_handle,
    ing_abort_ncell
);

  `include "cvy_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [NUM_CHAN-1:0] pop_req;
  output wire [NUM_CHAN-1:0] pop_grant;
  output wire [NUM_CHAN-1:0] pop_empty;
  input wire buf_free_valid;
  output wire ing_free_pop;
  input wire [NUM_CHAN-1:0] wr_req;
  output wire [NUM_CHAN-1:0] wr_done;
  input wire [NUM_CHAN*CELL_IDX_W-1:0] wr_cell;
  input wire [NUM_CHAN*CELL_W-1:0] wr_data;
  input wire [NUM_CHAN*CELL_IDX_W-1:0] wr_next;
  output wire ing_cell_wr_valid;
  input wire ing_cell_wr_ready;
  output reg [CELL_IDX_W-1:0] ing_cell_wr_cell;
  output reg [CELL_W-1:0] ing_cell_wr_data;
  output reg [CELL_IDX_W-1:0] ing_cell_wr_next;
  input wire [NUM_CHAN-1:0] desc_req;
  output wire [NUM_CHAN-1:0] desc_grant;
  input wire [NUM_CHAN*CELL_IDX_W-1:0] desc_handle;
  input wire [NUM_CHAN*DESC_W-1:0] desc_data;
  output reg ing_desc_wr_valid;
  output reg [CELL_IDX_W-1:0] ing_desc_wr_handle;
  output reg [DESC_W-1:0] ing_desc_wr_data;
  input wire [NUM_CHAN-1:0] abort_req;
  output wire [NUM_CHAN-1:0] abort_grant;
  input wire [NUM_CHAN*CELL_IDX_W-1:0] abort_handle;
  input wire [NUM_CHAN*NCELL_W-1:0] abort_ncell;
  output reg ing_abort_valid;
  input wire ing_abort_ready;
  output reg [CELL_IDX_W-1:0] ing_abort_handle;
  output reg [NCELL_W-1:0] ing_abort_ncell;

  integer c;

  // free list pops, one per cycle
  wire [NUM_CHAN-1:0] pop_pick;

  cvy_ing_rr #(
      .N(NUM_CHAN)
  ) u_pop_rr (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (pop_req),
      .take (ing_free_pop),
      .grant(pop_pick)
  );

  assign ing_free_pop = (pop_req != {NUM_CHAN{1'b0}}) && buf_free_valid;
  assign pop_grant = buf_free_valid ? pop_pick : {NUM_CHAN{1'b0}};
  assign pop_empty = buf_free_valid ? {NUM_CHAN{1'b0}} : pop_req;

  // cell writes; a stalled write keeps its channel
  reg wr_held;
  reg [NUM_CHAN-1:0] wr_held_sel;
  wire [NUM_CHAN-1:0] wr_pick;
  wire [NUM_CHAN-1:0] wr_sel;
  wire wr_fire;

  cvy_ing_rr #(
      .N(NUM_CHAN)
  ) u_wr_rr (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (wr_req),
      .take (wr_fire && !wr_held),
      .grant(wr_pick)
  );

  assign wr_sel = wr_held ? wr_held_sel : wr_pick;
  assign ing_cell_wr_valid = (wr_sel & wr_req) != {NUM_CHAN{1'b0}};
  assign wr_fire = ing_cell_wr_valid && ing_cell_wr_ready;

  // A channel's write is done by its own select and request, without the
  // OR over all channels behind wr_fire. The select holds one channel at
  // most.
  assign wr_done = ing_cell_wr_ready ? (wr_sel & wr_req) : {NUM_CHAN{1'b0}};

  always @(*) begin
    ing_cell_wr_cell = {CELL_IDX_W{1'b0}};
    ing_cell_wr_data = {CELL_W{1'b0}};
    ing_cell_wr_next = {CELL_IDX_W{1'b0}};
    for (c = 0; c < NUM_CHAN; c = c + 1) begin
      if (wr_sel[c]) begin
        ing_cell_wr_cell = wr_cell[c*CELL_IDX_W+:CELL_IDX_W];
        ing_cell_wr_data = wr_data[c*CELL_W+:CELL_W];
        ing_cell_wr_next = wr_next[c*CELL_IDX_W+:CELL_IDX_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_held <= 1'b0;
      wr_held_sel <= {NUM_CHAN{1'b0}};
    end else begin
      wr_held <= ing_cell_wr_valid && !ing_cell_wr_ready;
      wr_held_sel <= wr_sel;
    end
  end

  // descriptors, registered next to the PDU messages they precede
  //
  // The grant comes from a registered turn, so the wide data select does
  // not wait for the other channels' requests. The turn passes to a channel
  // left waiting, round robin, and stays with the last winner when none
  // waits.
  reg  [NUM_CHAN-1:0] desc_turn;
  wire [NUM_CHAN-1:0] desc_wait;
  wire [NUM_CHAN-1:0] desc_pick;

  assign desc_grant = desc_req & desc_turn;
  assign desc_wait  = desc_req & ~desc_turn;

  cvy_ing_rr #(
      .N(NUM_CHAN)
  ) u_desc_rr (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (desc_wait),
      .take (1'b1),
      .grant(desc_pick)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_turn <= {{(NUM_CHAN - 1) {1'b0}}, 1'b1};
    end else if (desc_wait != {NUM_CHAN{1'b0}}) begin
      desc_turn <= desc_pick;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_desc_wr_valid  <= 1'b0;
      ing_desc_wr_handle <= {CELL_IDX_W{1'b0}};
      ing_desc_wr_data   <= {DESC_W{1'b0}};
    end else begin
      ing_desc_wr_valid <= (desc_grant != {NUM_CHAN{1'b0}});
      for (c = 0; c < NUM_CHAN; c = c + 1) begin
        if (desc_turn[c]) begin
          ing_desc_wr_handle <= desc_handle[c*CELL_IDX_W+:CELL_IDX_W];
          ing_desc_wr_data   <= desc_data[c*DESC_W+:DESC_W];
        end
      end
    end
  end

  // aborts wait in the output register until taken
  //
  // As for the descriptors, the grant comes from a registered turn, so a
  // store's abort does not wait for the other channels' requests.
  reg  [NUM_CHAN-1:0] abort_turn;
  wire                abort_load;
  wire [NUM_CHAN-1:0] abort_wait;
  wire [NUM_CHAN-1:0] abort_pick;

  assign abort_load  = !ing_abort_valid || ing_abort_ready;
  assign abort_grant = abort_load ? (abort_req & abort_turn) : {NUM_CHAN{1'b0}};
  assign abort_wait  = abort_req & ~abort_turn;

  cvy_ing_rr #(
      .N(NUM_CHAN)
  ) u_abort_rr (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (abort_wait),
      .take (1'b1),
      .grant(abort_pick)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_turn <= {{(NUM_CHAN - 1) {1'b0}}, 1'b1};
    end else if (abort_wait != {NUM_CHAN{1'b0}}) begin
      abort_turn <= abort_pick;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_abort_valid  <= 1'b0;
      ing_abort_handle <= {CELL_IDX_W{1'b0}};
      ing_abort_ncell  <= {NCELL_W{1'b0}};
    end else if (abort_load) begin
      ing_abort_valid <= ((abort_req & abort_turn) != {NUM_CHAN{1'b0}});
      for (c = 0; c < NUM_CHAN; c = c + 1) begin
        if (abort_turn[c]) begin
          ing_abort_handle <= abort_handle[c*CELL_IDX_W+:CELL_IDX_W];
          ing_abort_ncell  <= abort_ncell[c*NCELL_W+:NCELL_W];
        end
      end
    end
  end

endmodule
