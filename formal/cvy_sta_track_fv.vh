  // The including harness declares clk, op_pick and TRACKED first.

  // one reset pulse at the start
  reg  started = 1'b0;
  wire rst_n = started;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // The indices every operation is drawn from. Left without an initial
  // value and held, each is an arbitrary constant.
  reg [TRACKED*STATE_IDX_W-1:0] track;
  wire [STATE_IDX_W-1:0] op_index = track[op_pick*STATE_IDX_W+:STATE_IDX_W];

  always @(posedge clk) begin
    track <= track;
  end

`ifdef FORMAL
  integer first;
  integer second;

  always @(*) begin
    for (first = 0; first < TRACKED; first = first + 1) begin
      assume (track[first*STATE_IDX_W+:STATE_IDX_W] < NUM_STATE);
      for (second = first + 1; second < TRACKED; second = second + 1) begin
        assume (track[first*STATE_IDX_W+:STATE_IDX_W] != track[second*STATE_IDX_W+:STATE_IDX_W]);
      end
    end
    assume (op_pick < TRACKED);
  end
`endif
