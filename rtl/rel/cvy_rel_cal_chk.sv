module cvy_rel_cal_chk (
    clk,
    rst_n,
    valid_s2,
    hold_s2,
    full_s2,
    store_s2,
    fifo_s2,
    tag_s2,
    take,
    chain_take
);

  `include "cvy_defs.vh"

  localparam NUM_FIFO = 160;
  localparam FIFO_W = 8;
  localparam DUE_W = 18;

  input wire clk;
  input wire rst_n;
  input wire valid_s2;
  input wire hold_s2;
  input wire full_s2;
  input wire store_s2;
  input wire [FIFO_W-1:0] fifo_s2;
  input wire [DUE_W+EPOCH_W-1:0] tag_s2;
  input wire take;
  input wire chain_take;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  wire [  DUE_W-1:0] due_s2 = tag_s2[DUE_W-1:0];
  wire [EPOCH_W-1:0] stamp_epoch_s2 = tag_s2[DUE_W+:EPOCH_W];

  // without a free entry the outcome is released at once
  c_calendar_full :
  cover property (valid_s2 && hold_s2 && full_s2);

  c_chain :
  cover property (chain_take [* 31]);

  a_fifo_index :
  assert property (store_s2 |-> fifo_s2 < NUM_FIFO);

  // entries of one source and class arrive with due times that never decrease
  logic [NUM_FIFO-1:0] stored;
  logic [DUE_W-1:0] last_due[NUM_FIFO];
  logic [EPOCH_W-1:0] last_epoch[NUM_FIFO];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored <= '0;
    end else if (store_s2) begin
      stored[fifo_s2] <= 1'b1;
      last_due[fifo_s2] <= due_s2;
      last_epoch[fifo_s2] <= stamp_epoch_s2;
    end
  end

  a_fifo_due_order :
  assert property (store_s2 && stored[fifo_s2] && last_epoch[fifo_s2] == stamp_epoch_s2 |-> $signed(
      due_s2 - last_due[fifo_s2]
  ) >= 0)
  else $error("fifo %0d stores due %0d after %0d", fifo_s2, due_s2, last_due[fifo_s2]);

  a_chain_is_take :
  assert property (chain_take |-> take);

endmodule

bind cvy_rel_cal cvy_rel_cal_chk u_cvy_rel_cal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .valid_s2(valid_s2),
    .hold_s2(hold_s2),
    .full_s2(full_s2),
    .store_s2(store_s2),
    .fifo_s2(fifo_s2),
    .tag_s2(tag_s2),
    .take(take),
    .chain_take(chain_take)
);
