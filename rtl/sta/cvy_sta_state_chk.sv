module cvy_sta_state_chk (
    clk,
    rst_n,
    init_done,
    sweep_index,
    valid_s6,
    init_s6,
    index_s6,
    gen_s6,
    rate_s6,
    pass_s6,
    gen_ok_s6,
    sec_s6,
    stand_s6,
    cand_s6,
    low_mask_s6,
    rate_write_s6,
    fresh_write_s6,
    cost_s6,
    limit_s6,
    ceiling_s6,
    restart_s6,
    current_s6,
    next_s6,
    valid_s7,
    index_s7,
    value_s7,
    ram_wr_en,
    ram_wr_addr,
    ram_wr_data
);

  `include "cvy_defs.vh"

  localparam PROD_W = LEN_W + RATE_COST_W;
  localparam LOW_W = 32;

  input wire clk;
  input wire rst_n;
  input wire init_done;
  input wire [STATE_IDX_W-1:0] sweep_index;
  input wire valid_s6;
  input wire init_s6;
  input wire [STATE_IDX_W-1:0] index_s6;
  input wire [GEN_W-1:0] gen_s6;
  input wire rate_s6;
  input wire pass_s6;
  input wire gen_ok_s6;
  input wire sec_s6;
  input wire stand_s6;
  input wire [FRESH_W-1:0] cand_s6;
  input wire [LOW_W-1:0] low_mask_s6;
  input wire rate_write_s6;
  input wire fresh_write_s6;
  input wire [PROD_W-1:0] cost_s6;
  input wire [RATE_TIME_W-1:0] limit_s6;
  input wire [RATE_TIME_W-1:0] ceiling_s6;
  input wire [RATE_TIME_W-1:0] restart_s6;
  input wire [STATE_W-1:0] current_s6;
  input wire [STATE_W-1:0] next_s6;
  input wire valid_s7;
  input wire [STATE_IDX_W-1:0] index_s7;
  input wire [STATE_W-1:0] value_s7;
  input wire ram_wr_en;
  input wire [STATE_IDX_W-1:0] ram_wr_addr;
  input wire [STATE_W-1:0] ram_wr_data;

  // Shadow of the route state, updated in program order at the modify
  // stage. The value an operation modifies must equal it, whatever mix of
  // ram data and forwarding produced that value.
  logic [STATE_W-1:0] shadow[NUM_STATE];
  wire [STATE_W-1:0] shadow_value = shadow[index_s6];

  wire [RATE_TIME_W-1:0] time_before = current_s6[STATE_TIME_LSB+:RATE_TIME_W];
  wire [RATE_TIME_W-1:0] time_after = next_s6[STATE_TIME_LSB+:RATE_TIME_W];
  wire [RATE_TIME_W-1:0] time_step = time_after - time_before;
  wire rate_write = valid_s6 && !init_s6 && rate_write_s6;
  wire fresh_write = valid_s6 && !init_s6 && fresh_write_s6;

  // Rate rule on the route's own word. An idle route (time above the
  // ceiling) passes, because the rate stage sends no cost above the burst.
  wire [RATE_TIME_W-1:0] shadow_time = shadow_value[STATE_TIME_LSB+:RATE_TIME_W];
  wire rate_ref = ($signed(shadow_time - ceiling_s6) > 0) || ($signed(shadow_time - limit_s6) <= 0);

  // the stand check in another form: V - 1 - L modulo 2^64 is below 2^F
  wire [FRESH_W-1:0] stored_fresh = current_s6[STATE_FRESH_LSB+:FRESH_W];
  wire [FRESH_W-1:0] below_cand = cand_s6 - stored_fresh - 1'b1;
  wire stand_ref = (below_cand <= {{(FRESH_W - LOW_W) {1'b0}}, low_mask_s6});
  wire [FRESH_W-1:0] fresh_step = cand_s6 - stored_fresh;

  always @(posedge clk) begin
    if (!init_done && ram_wr_en) begin
      shadow[ram_wr_addr] <= ram_wr_data;
    end else if (valid_s6) begin
      shadow[index_s6] <= next_s6;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_forwarding :
  assert property (valid_s6 |-> current_s6 === shadow_value)
  else
    $error(
        "state %0d modified from %h, expected %h",
        $sampled(
            index_s6
        ),
        $sampled(
            current_s6
        ),
        $sampled(
            shadow_value
        )
    );

  // the word returned to the commit pipeline is the route's state after the operation
  a_value :
  assert property (valid_s7 |-> value_s7 === shadow[index_s7])
  else $error("state %0d returned %h", $sampled(index_s7), $sampled(value_s7));

  // a read command carries no generation, so its check may be unknown
  a_gen_check :
  assert property (valid_s6 && !init_s6 |->
                   gen_ok_s6 === (shadow_value[STATE_GEN_LSB+:GEN_W] == gen_s6));

  a_rate_check :
  assert property (valid_s6 && rate_s6 |-> pass_s6 == rate_ref)
  else $error("rate check of state %0d is %0d", $sampled(index_s6), $sampled(pass_s6));

  a_no_ops_in_sweep :
  assert property (!init_done |-> !valid_s6);

  a_index_range :
  assert property (valid_s6 |-> index_s6 < NUM_STATE)
  else $error("state index %0d out of range", $sampled(index_s6));

  a_sweep_zero :
  assert property (!init_done |-> ram_wr_en && ram_wr_addr == sweep_index &&
                   ram_wr_data == {STATE_W{1'b0}});

  // only an init and a passing rate check move the rate time
  a_rate_write_checked :
  assert property (rate_write |-> rate_s6 && gen_ok_s6 && pass_s6);

  a_time_kept :
  assert property (valid_s6 && !init_s6 && !rate_write |-> time_after == time_before)
  else $error("rate time of state %0d changed without a pass", $sampled(index_s6));

  // a pass moves the time to the restart value or forward by the cost
  a_time_step :
  assert property (rate_write |-> time_after == restart_s6 ||
                   time_step == {{(RATE_TIME_W - PROD_W) {1'b0}}, cost_s6})
  else $error("rate time of state %0d stepped by %h", $sampled(index_s6), $sampled(time_step));

  a_rest_kept :
  assert property (valid_s6 && !init_s6 |-> next_s6[STATE_GEN_LSB+:GEN_W] ==
                   current_s6[STATE_GEN_LSB+:GEN_W]);

  // freshness moves only to a candidate that stands, and only forward
  a_fresh_kept :
  assert property (valid_s6 && !init_s6 && !fresh_write |-> next_s6[STATE_FRESH_LSB+:FRESH_W] ==
                   stored_fresh)
  else $error("freshness of state %0d changed without an accept", $sampled(index_s6));

  a_fresh_write :
  assert property (fresh_write |-> sec_s6 && gen_ok_s6 && stand_s6 &&
                   next_s6[STATE_FRESH_LSB+:FRESH_W] == cand_s6 &&
                   fresh_step != {FRESH_W{1'b0}} && fresh_step <= (64'd1 << LOW_W))
  else
    $error(
        "freshness of state %0d written to %h from %h",
        $sampled(
            index_s6
        ),
        $sampled(
            cand_s6
        ),
        $sampled(
            stored_fresh
        )
    );

  a_stand :
  assert property (valid_s6 && sec_s6 |-> stand_s6 == stand_ref)
  else
    $error(
        "stand check of state %0d is %0d for L %h, V %h",
        $sampled(
            index_s6
        ),
        $sampled(
            stand_s6
        ),
        $sampled(
            stored_fresh
        ),
        $sampled(
            cand_s6
        )
    );

endmodule

bind cvy_sta_state cvy_sta_state_chk u_cvy_sta_state_chk (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .sweep_index(sweep_index),
    .valid_s6(valid_s6),
    .init_s6(init_s6),
    .index_s6(index_s6),
    .gen_s6(gen_s6),
    .rate_s6(rate_s6),
    .pass_s6(pass_s6),
    .gen_ok_s6(gen_ok_s6),
    .sec_s6(sec_s6),
    .stand_s6(stand_s6),
    .cand_s6(cand_s6),
    .low_mask_s6(low_mask_s6),
    .rate_write_s6(rate_write_s6),
    .fresh_write_s6(fresh_write_s6),
    .cost_s6(cost_s6),
    .limit_s6(limit_s6),
    .ceiling_s6(ceiling_s6),
    .restart_s6(restart_s6),
    .current_s6(current_s6),
    .next_s6(next_s6),
    .valid_s7(valid_s7),
    .index_s7(index_s7),
    .value_s7(value_s7),
    .ram_wr_en(ram_wr_en),
    .ram_wr_addr(ram_wr_addr),
    .ram_wr_data(ram_wr_data)
);
