module cvy_sta_state_chk (
    clk,
    rst_n,
    init_done,
    sweep_index,
    valid_s4,
    index_s4,
    current_s4,
    next_s4,
    ram_wr_en,
    ram_wr_addr,
    ram_wr_data
);

  `include "cvy_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire init_done;
  input wire [STATE_IDX_W-1:0] sweep_index;
  input wire valid_s4;
  input wire [STATE_IDX_W-1:0] index_s4;
  input wire [STATE_W-1:0] current_s4;
  input wire [STATE_W-1:0] next_s4;
  input wire ram_wr_en;
  input wire [STATE_IDX_W-1:0] ram_wr_addr;
  input wire [STATE_W-1:0] ram_wr_data;

  // Shadow of the route state, updated in program order at the modify
  // stage. The value an operation modifies must equal it, whatever mix of
  // ram data and forwarding produced that value.
  logic [STATE_W-1:0] shadow[NUM_STATE];
  wire [STATE_W-1:0] shadow_value = shadow[index_s4];

  always @(posedge clk) begin
    if (!init_done && ram_wr_en) begin
      shadow[ram_wr_addr] <= ram_wr_data;
    end else if (valid_s4) begin
      shadow[index_s4] <= next_s4;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_forwarding :
  assert property (valid_s4 |-> current_s4 === shadow_value)
  else
    $error(
        "state %0d modified from %h, expected %h",
        $sampled(
            index_s4
        ),
        $sampled(
            current_s4
        ),
        $sampled(
            shadow_value
        )
    );

  a_no_ops_in_sweep :
  assert property (!init_done |-> !valid_s4);

  a_index_range :
  assert property (valid_s4 |-> index_s4 < NUM_STATE)
  else $error("state index %0d out of range", $sampled(index_s4));

  a_sweep_zero :
  assert property (!init_done |-> ram_wr_en && ram_wr_addr == sweep_index &&
                   ram_wr_data == {STATE_W{1'b0}});

endmodule

bind cvy_sta_state cvy_sta_state_chk u_cvy_sta_state_chk (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .sweep_index(sweep_index),
    .valid_s4(valid_s4),
    .index_s4(index_s4),
    .current_s4(current_s4),
    .next_s4(next_s4),
    .ram_wr_en(ram_wr_en),
    .ram_wr_addr(ram_wr_addr),
    .ram_wr_data(ram_wr_data)
);
