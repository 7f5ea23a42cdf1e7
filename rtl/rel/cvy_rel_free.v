module cvy_rel_free (
    clk,
    rst_n,
    give,
    give_addr,
    take,
    free_valid,
    free_addr,
    free_next
);

  parameter NUM_ENTRY = 4096;

  localparam ADDR_W = $clog2(NUM_ENTRY);
  localparam FRESH_W = ADDR_W + 1;

  input wire clk;
  input wire rst_n;
  input wire give;
  input wire [ADDR_W-1:0] give_addr;
  input wire take;
  output wire free_valid;
  output wire [ADDR_W-1:0] free_addr;
  output wire free_next;

  // Never used entries go first, then those given back. The next two wait
  // in registers, refilled by what the registers show, so that the refill
  // does not wait for the take.
  reg [FRESH_W-1:0] fresh;
  reg [1:0] count;
  reg [ADDR_W-1:0] first;
  reg [ADDR_W-1:0] second;
  wire fresh_left;
  wire given_valid;
  wire [ADDR_W-1:0] given_addr;
  wire given_filled;
  wire [FRESH_W-1:0] given_count;
  wire refill;
  wire [ADDR_W-1:0] refill_addr;
  wire [1:0] left;

  assign fresh_left = !fresh[ADDR_W];
  assign refill = (count != 2'd2) && (fresh_left || given_valid);
  assign refill_addr = fresh_left ? fresh[ADDR_W-1:0] : given_addr;
  assign left = count - {1'b0, take};

  assign free_valid = (count != 2'd0);
  assign free_addr = first;
  assign free_next = (left != 2'd0) || refill;

  cvy_rel_fifo #(
      .DEPTH(NUM_ENTRY),
      .WIDTH(ADDR_W)
  ) u_given (
      .clk(clk),
      .rst_n(rst_n),
      .push(give),
      .push_data(give_addr),
      .pop(refill && !fresh_left),
      .head_valid(given_valid),
      .head_data(given_addr),
      .filled(given_filled),
      .count(given_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh  <= {FRESH_W{1'b0}};
      count  <= 2'd0;
      first  <= {ADDR_W{1'b0}};
      second <= {ADDR_W{1'b0}};
    end else begin
      if (refill && fresh_left) begin
        fresh <= fresh + 1'b1;
      end
      count <= left + {1'b0, refill};

      // a take moves the second entry up, a refill fills the first gap
      if (take && count == 2'd2) begin
        first <= second;
      end else if (refill && left == 2'd0) begin
        first <= refill_addr;
      end
      if (refill && left == 2'd1) begin
        second <= refill_addr;
      end
    end
  end

  wire unused_given;

  assign unused_given = ^{given_filled, given_count};

endmodule
