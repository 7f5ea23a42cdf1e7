module cvy_rel_fifo (
    clk,
    rst_n,
    push,
    push_data,
    pop,
    head_valid,
    head_data,
    count
);

  parameter DEPTH = 256;
  parameter WIDTH = 32;

  localparam ADDR_W = $clog2(DEPTH);
  localparam COUNT_W = ADDR_W + 1;

  input wire clk;
  input wire rst_n;
  input wire push;
  input wire [WIDTH-1:0] push_data;
  input wire pop;
  output wire head_valid;
  output wire [WIDTH-1:0] head_data;
  output reg [COUNT_W-1:0] count;

  // The neighbours of the count are kept in registers, so that the late push
  // and pop only select among them and no adder follows the select.
  reg [COUNT_W-1:0] count_up;
  reg [COUNT_W-1:0] count_down;

  reg [COUNT_W-1:0] wr_ptr;
  reg [COUNT_W-1:0] rd_ptr;
  reg [WIDTH-1:0] slot0;
  reg [WIDTH-1:0] slot1;
  reg [1:0] slots;
  reg inflight;
  wire [WIDTH-1:0] rd_data;
  wire ram_has;
  wire [1:0] slots_after_pop;
  wire fetch;
  wire [WIDTH-1:0] slot0_kept;
  wire [WIDTH-1:0] slot0_popped;
  wire [WIDTH-1:0] slot1_next;

  cvy_ram_tp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk(clk),
      .rd_en(fetch),
      .rd_addr(rd_ptr[ADDR_W-1:0]),
      .rd_data(rd_data),
      .wr_en(push),
      .wr_addr(wr_ptr[ADDR_W-1:0]),
      .wr_data(push_data)
  );

  // two prefetched words ahead of the array keep one pop per cycle
  assign ram_has = (wr_ptr != rd_ptr);
  assign slots_after_pop = slots - {1'b0, pop};
  assign fetch = ram_has && ({1'b0, slots_after_pop} + {2'b00, inflight} < 3'd2);

  assign head_valid = (slots != 2'd0);
  assign head_data = slot0;

  // Both outcomes of the late pop are prepared, so that it only selects the
  // words at the end. The word that arrives goes behind those that stay.
  assign slot0_kept = (inflight && slots == 2'd0) ? rd_data : slot0;
  assign slot0_popped = (inflight && slots == 2'd1) ? rd_data : slot1;
  assign slot1_next = (inflight && (pop ? slots != 2'd1 : slots != 2'd0)) ? rd_data : slot1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {COUNT_W{1'b0}};
      rd_ptr <= {COUNT_W{1'b0}};
      count <= {COUNT_W{1'b0}};
      count_up <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
      count_down <= {COUNT_W{1'b1}};
      inflight <= 1'b0;
      slots <= 2'd0;
      slot0 <= {WIDTH{1'b0}};
      slot1 <= {WIDTH{1'b0}};
    end else begin
      if (push) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (fetch) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      if (push && !pop) begin
        count <= count_up;
        count_up <= count_up + 1'b1;
        count_down <= count;
      end else if (pop && !push) begin
        count <= count_down;
        count_up <= count;
        count_down <= count_down - 1'b1;
      end
      inflight <= fetch;
      slots <= slots_after_pop + {1'b0, inflight};

      slot0 <= pop ? slot0_popped : slot0_kept;
      slot1 <= slot1_next;
    end
  end

endmodule
