module cvy_sta_state_fv (
    clk,
    op_valid,
    op_cmd,
    op_code,
    op_pick,
    op_gen,
    op_fresh,
    op_time,
    op_rate,
    op_start,
    op_cost,
    op_tau,
    op_sec,
    op_mac_pass,
    op_cand,
    op_fresh_bits,
    op_window,
    op_live
);

  `include "cvy_defs.vh"

  localparam PROD_W = LEN_W + RATE_COST_W;
  localparam TAU_W = RATE_BURST_W + FRAC_W;
  localparam TRACKED = 3;
  localparam PICK_W = 2;
  localparam LOW_W = 32;
  localparam FLOOR_W = WINDOW_W + 2;

  input wire clk;
  input wire op_valid;
  input wire op_cmd;
  input wire [ST_OP_W-1:0] op_code;
  input wire [PICK_W-1:0] op_pick;
  input wire [GEN_W-1:0] op_gen;
  input wire [FRESH_W-1:0] op_fresh;
  input wire [RATE_TIME_W-1:0] op_time;
  input wire op_rate;
  input wire [RATE_TIME_W-1:0] op_start;
  input wire [PROD_W-1:0] op_cost;
  input wire [TAU_W-1:0] op_tau;
  input wire op_sec;
  input wire op_mac_pass;
  input wire [FRESH_W-1:0] op_cand;
  input wire [FRESH_BITS_W-1:0] op_fresh_bits;
  input wire [WINDOW_W-1:0] op_window;
  input wire op_live;

  `include "cvy_sta_track_fv.vh"

  // rate sums as the rate stage forms them
  wire [RATE_TIME_W-1:0] start_time = op_start;
  wire [RATE_TIME_W-1:0] ceiling = start_time + {{(RATE_TIME_W - TAU_W) {1'b0}}, op_tau};
  wire [RATE_TIME_W-1:0] limit = ceiling - {{(RATE_TIME_W - PROD_W) {1'b0}}, op_cost};
  wire [RATE_TIME_W-1:0] restart = start_time + {{(RATE_TIME_W - PROD_W) {1'b0}}, op_cost};

  // freshness operands as the commit pipeline forms them
  wire [LOW_W-1:0] low_mask = ~({LOW_W{1'b1}} << op_fresh_bits);
  wire [FRESH_W-1:0] high_mask = ~{{(FRESH_W - LOW_W) {1'b0}}, low_mask};
  wire [FRESH_W-1:0] cand_prev = op_cand - ({{(FRESH_W - 1) {1'b0}}, 1'b1} << op_fresh_bits);
  wire [FRESH_W-1:0] floor = op_cand - {{(FRESH_W - WINDOW_W) {1'b0}}, op_window};

  wire init_done;
  wire gen_ok_s7;
  wire rate_pass_s7;
  wire stand_s7;
  wire fresh_ok_s7;
  wire [STATE_W-1:0] value_s7;

  cvy_sta_state u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .op_valid_s5(op_valid),
      .op_cmd_s5(op_cmd),
      .op_code_s5(op_code),
      .op_index_s5(op_index),
      .op_gen_s5(op_gen),
      .op_fresh_s5(op_fresh),
      .op_time_s5(op_time),
      .op_rate_s5(op_rate),
      .op_start_s5(op_start),
      .op_cost_s5(op_cost),
      .op_limit_s5(limit),
      .op_ceiling_s5(ceiling),
      .op_restart_s5(restart),
      .op_sec_s5(op_sec),
      .op_mac_pass_s5(op_mac_pass),
      .op_cand_s5(op_cand),
      .op_cand_prev_s5(cand_prev),
      .op_high_mask_s5(high_mask),
      .op_low_mask_s5(low_mask),
      .op_floor_s5(floor[FLOOR_W-1:0]),
      .op_live_s6(op_live),
      .gen_ok_s7(gen_ok_s7),
      .rate_pass_s7(rate_pass_s7),
      .stand_s7(stand_s7),
      .fresh_ok_s7(fresh_ok_s7),
      .value_s7(value_s7)
  );

`ifdef FORMAL
  always @(*) begin
    assume (!op_valid || init_done);
    assume (!op_cmd || op_valid);
    // the rate stage sends no update for a cost above the burst
    assume (!(op_valid && !op_cmd && op_rate) || op_cost <= op_tau);
    assume (op_fresh_bits <= 32);
  end
`endif

  // rate rule of the interface specification, differences taken as signed
  function automatic model_pass;
    input [STATE_W-1:0] word;
    input [RATE_TIME_W-1:0] start_value;
    input [RATE_TIME_W-1:0] cost;
    input [RATE_TIME_W-1:0] tau;
    reg [RATE_TIME_W-1:0] stored;
    reg [RATE_TIME_W-1:0] used;
    begin
      stored = word[STATE_TIME_LSB+:RATE_TIME_W];
      used = ($signed(stored - (start_value + tau)) > 0) ? start_value : stored;
      model_pass = ($signed(used - (start_value + tau - cost)) <= 0);
    end
  endfunction

  // freshness rule: V stands when V - 2^F <= L < V, and passes when V - L
  // is within the window
  function automatic model_stand;
    input [STATE_W-1:0] word;
    input [FRESH_W-1:0] cand;
    input [FRESH_BITS_W-1:0] bits;
    reg [FRESH_W-1:0] ahead;
    begin
      ahead = cand - word[STATE_FRESH_LSB+:FRESH_W];
      model_stand = (ahead != {FRESH_W{1'b0}}) &&
          (ahead <= ({{(FRESH_W - 1) {1'b0}}, 1'b1} << bits));
    end
  endfunction

  function automatic model_fresh_ok;
    input [STATE_W-1:0] word;
    input [FRESH_W-1:0] cand;
    input [WINDOW_W-1:0] window;
    begin
      model_fresh_ok = (cand - word[STATE_FRESH_LSB+:FRESH_W]) <=
          {{(FRESH_W - WINDOW_W) {1'b0}}, window};
    end
  endfunction

  // sequential model of one operation
  function automatic [STATE_W-1:0] model_step;
    input [STATE_W-1:0] word;
    input cmd;
    input [ST_OP_W-1:0] code;
    input [GEN_W-1:0] gen;
    input [FRESH_W-1:0] fresh;
    input [RATE_TIME_W-1:0] time_value;
    input rate;
    input [RATE_TIME_W-1:0] start_value;
    input [RATE_TIME_W-1:0] cost;
    input [RATE_TIME_W-1:0] tau;
    input sec;
    input mac_pass;
    input [FRESH_W-1:0] cand;
    input [FRESH_BITS_W-1:0] bits;
    input [WINDOW_W-1:0] window;
    input live;
    reg [RATE_TIME_W-1:0] stored;
    reg [RATE_TIME_W-1:0] used;
    reg gen_ok;
    reg rate_ok;
    reg sec_ok;
    begin
      model_step = word;
      gen_ok = (word[STATE_GEN_LSB+:GEN_W] == gen);
      rate_ok = model_pass(word, start_value, cost, tau);
      sec_ok = !sec || (model_stand(word, cand, bits) && model_fresh_ok(word, cand, window) &&
                        mac_pass);
      stored = word[STATE_TIME_LSB+:RATE_TIME_W];
      used = ($signed(stored - (start_value + tau)) > 0) ? start_value : stored;
      if (cmd && code == ST_OP_INIT) begin
        model_step[STATE_FRESH_LSB+:FRESH_W] = fresh;
        model_step[STATE_TIME_LSB+:RATE_TIME_W] = time_value;
        model_step[STATE_GEN_LSB+:GEN_W] = word[STATE_GEN_LSB+:GEN_W] + 1'b1;
      end else if (!cmd && live && gen_ok && sec_ok) begin
        if (rate && rate_ok) begin
          model_step[STATE_TIME_LSB+:RATE_TIME_W] = (($signed(used - start_value) < 0) ?
                                                     start_value : used) + cost;
        end
        if (sec && (!rate || rate_ok)) begin
          model_step[STATE_FRESH_LSB+:FRESH_W] = cand;
        end
      end
    end
  endfunction

  // operation copies
  reg valid_s6;
  reg cmd_s6;
  reg [ST_OP_W-1:0] code_s6;
  reg [PICK_W-1:0] pick_s6;
  reg [GEN_W-1:0] gen_s6;
  reg [FRESH_W-1:0] fresh_s6;
  reg [RATE_TIME_W-1:0] time_s6;
  reg rate_s6;
  reg [RATE_TIME_W-1:0] start_s6;
  reg [RATE_TIME_W-1:0] cost_s6;
  reg [RATE_TIME_W-1:0] tau_s6;
  reg sec_s6;
  reg mac_pass_s6;
  reg [FRESH_W-1:0] cand_s6;
  reg [FRESH_BITS_W-1:0] bits_s6;
  reg [WINDOW_W-1:0] window_s6;

  always @(posedge clk) begin
    valid_s6 <= rst_n && op_valid;
    cmd_s6   <= op_cmd;
    code_s6  <= op_code;
    pick_s6  <= op_pick;
    gen_s6   <= op_gen;
    fresh_s6 <= op_fresh;
    time_s6  <= op_time;
    rate_s6  <= op_rate;
    start_s6 <= start_time;
    cost_s6  <= {{(RATE_TIME_W - PROD_W) {1'b0}}, op_cost};
    tau_s6   <= {{(RATE_TIME_W - TAU_W) {1'b0}}, op_tau};
    sec_s6 <= op_sec;
    mac_pass_s6 <= op_mac_pass;
    cand_s6 <= op_cand;
    bits_s6 <= op_fresh_bits;
    window_s6 <= op_window;
  end

  // one word per tracked index, updated in operation order
  reg [STATE_W-1:0] shadow[0:TRACKED-1];
  wire [STATE_W-1:0] expected_s6 = shadow[pick_s6];
  wire [STATE_W-1:0] next_s6 = model_step(
      expected_s6, cmd_s6, code_s6, gen_s6, fresh_s6, time_s6, rate_s6, start_s6, cost_s6, tau_s6,
      sec_s6, mac_pass_s6, cand_s6, bits_s6, window_s6, op_live
  );

  integer index;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (index = 0; index < TRACKED; index = index + 1) begin
        shadow[index] <= {STATE_W{1'b0}};
      end
    end else if (valid_s6) begin
      shadow[pick_s6] <= next_s6;
    end
  end

  // expected results
  reg valid_s7;
  reg cmd_s7;
  reg rate_s7;
  reg [PICK_W-1:0] pick_s7;
  reg [STATE_W-1:0] next_s7;
  reg gen_ok_expected_s7;
  reg pass_expected_s7;
  reg sec_s7;
  reg stand_expected_s7;
  reg fresh_ok_expected_s7;

  always @(posedge clk) begin
    valid_s7 <= rst_n && valid_s6;
    cmd_s7 <= cmd_s6;
    rate_s7 <= rate_s6;
    pick_s7 <= pick_s6;
    next_s7 <= next_s6;
    gen_ok_expected_s7 <= (expected_s6[STATE_GEN_LSB+:GEN_W] == gen_s6);
    pass_expected_s7 <= model_pass(expected_s6, start_s6, cost_s6, tau_s6);
    sec_s7 <= sec_s6;
    stand_expected_s7 <= model_stand(expected_s6, cand_s6, bits_s6);
    fresh_ok_expected_s7 <= model_fresh_ok(expected_s6, cand_s6, window_s6);
  end

  // read value and ram words
  wire [STATE_W-1:0] read_s6 = u_dut.current_s6;
  wire [STATE_IDX_W-1:0] sweep_index = u_dut.sweep_index;
  wire [STATE_W-1:0] stored[0:TRACKED-1];

  genvar slot;
  generate
    for (slot = 0; slot < TRACKED; slot = slot + 1) begin : g_slot
      assign stored[slot] = u_dut.u_state_ram.g_array.mem[track[slot*STATE_IDX_W+:STATE_IDX_W]];

`ifdef FORMAL
      // invariants for the induction
      always @(*) begin
        if (rst_n) begin
          p_zero_in_sweep : assert (init_done || shadow[slot] == {STATE_W{1'b0}});
          p_swept :
          assert (init_done || sweep_index <= track[slot*STATE_IDX_W+:STATE_IDX_W] ||
                            stored[slot] == {STATE_W{1'b0}});
          p_stored :
          assert (!init_done || (valid_s7 && pick_s7 == slot) || stored[slot] == shadow[slot]);
        end
      end
`endif
    end
  endgenerate

`ifdef FORMAL
  always @(*) begin
    if (rst_n) begin
      p_read : assert (!valid_s6 || read_s6 == expected_s6);
      p_value : assert (!valid_s7 || value_s7 == next_s7);
      p_gen_ok : assert (!valid_s7 || cmd_s7 || gen_ok_s7 == gen_ok_expected_s7);
      p_rate_pass : assert (!(valid_s7 && !cmd_s7 && rate_s7) || rate_pass_s7 == pass_expected_s7);
      p_stand : assert (!(valid_s7 && !cmd_s7 && sec_s7) || stand_s7 == stand_expected_s7);
      p_fresh_ok :
      assert (!(valid_s7 && !cmd_s7 && sec_s7 && stand_expected_s7) ||
               fresh_ok_s7 == fresh_ok_expected_s7);

      // invariants for the induction
      p_sweep_end : assert (init_done ? sweep_index == NUM_STATE : sweep_index < NUM_STATE);
      p_idle_in_sweep : assert (init_done || (!valid_s6 && !valid_s7));
    end
  end
`else
  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_read :
  assert property (valid_s6 |-> read_s6 == expected_s6);
  a_value :
  assert property (valid_s7 |-> value_s7 == next_s7);
  a_gen_ok :
  assert property (valid_s7 && !cmd_s7 |-> gen_ok_s7 == gen_ok_expected_s7);
  a_rate_pass :
  assert property (valid_s7 && !cmd_s7 && rate_s7 |-> rate_pass_s7 == pass_expected_s7);
  a_stand :
  assert property (valid_s7 && !cmd_s7 && sec_s7 |-> stand_s7 == stand_expected_s7);
  a_fresh_ok :
  assert property (valid_s7 && !cmd_s7 && sec_s7 && stand_expected_s7 |->
                   fresh_ok_s7 == fresh_ok_expected_s7);
`endif

endmodule
