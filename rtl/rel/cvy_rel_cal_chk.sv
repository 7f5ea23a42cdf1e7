module cvy_rel_cal_chk (
    clk,
    rst_n,
    valid_s2,
    hold_s2,
    full_s2,
    store_s2,
    fifo_s2,
    empty_s2,
    head_valid,
    imm_valid,
    tag_s2,
    tail_s2,
    tail_of_s2,
    link_write,
    take,
    take_addr,
    chain_take,
    chain,
    chain_fifo,
    chain_source_hot,
    chain_class_hot,
    chain_addr,
    chain_more,
    chain_link,
    last_link,
    tail_of_chain
);

  `include "cvy_defs.vh"

  localparam NUM_FIFO = 160;
  localparam FIFO_W = 8;
  localparam DUE_W = 18;
  localparam ADDR_W = 12;
  localparam NUM_SLOT = 256;

  input wire clk;
  input wire rst_n;
  input wire valid_s2;
  input wire hold_s2;
  input wire full_s2;
  input wire store_s2;
  input wire [FIFO_W-1:0] fifo_s2;
  input wire empty_s2;
  input wire [NUM_SLOT-1:0] head_valid;
  input wire imm_valid;
  input wire [DUE_W+EPOCH_W-1:0] tag_s2;
  input wire [ADDR_W-1:0] tail_s2;
  input wire [ADDR_W-1:0] tail_of_s2;
  input wire link_write;
  input wire take;
  input wire [ADDR_W-1:0] take_addr;
  input wire chain_take;
  input wire chain;
  input wire [FIFO_W-1:0] chain_fifo;
  input wire [NUM_PORT-1:0] chain_source_hot;
  input wire [DELAY_CLASSES-1:0] chain_class_hot;
  input wire [ADDR_W-1:0] chain_addr;
  input wire chain_more;
  input wire chain_link;
  input wire last_link;
  input wire [ADDR_W-1:0] tail_of_chain;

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

  // an arrival links to the entry that the mover has just taken
  c_link_at_take :
  cover property (chain && chain_link);

  a_fifo_index :
  assert property (store_s2 |-> fifo_s2 < NUM_FIFO);

  // decisions and reads made a stage early
  a_store_early :
  assert property (store_s2 == (valid_s2 && hold_s2 && !full_s2))
  else $error("store decided early as %0b", store_s2);

  a_tail_early :
  assert property (valid_s2 |-> tail_s2 == tail_of_s2)
  else $error("tail of fifo %0d read early as %0d, now %0d", fifo_s2, tail_s2, tail_of_s2);

  a_empty_early :
  assert property (store_s2 |-> empty_s2 == !head_valid[fifo_s2])
  else $error("fifo %0d found empty early as %0b", fifo_s2, empty_s2);

  a_imm_early :
  assert property (imm_valid == (valid_s2 && !store_s2));

  // an arrival into an empty fifo is its head in the next cycle
  a_start :
  assert property (store_s2 && empty_s2 |=> head_valid[$past(fifo_s2)])
  else $error("fifo %0d not started", $past(fifo_s2));

  // the mover's view of its fifo, formed a cycle ahead
  a_chain_one_hot :
  assert property (chain |-> chain_source_hot == (NUM_PORT'(1) << chain_fifo[FIFO_W-1:DELAY_CLASS_W]) &&
      chain_class_hot == (DELAY_CLASSES'(1) << chain_fifo[DELAY_CLASS_W-1:0]));

  a_chain_has_head :
  assert property (chain |-> head_valid[chain_fifo])
  else $error("fifo %0d under the mover without a head", chain_fifo);

  a_chain_more :
  assert property (chain |-> chain_more == (tail_of_chain != chain_addr))
  else
    $error(
        "fifo %0d: tail %0d, taken %0d, more %0b", chain_fifo, tail_of_chain, chain_addr, chain_more
    );

  a_chain_link :
  assert property (chain |-> chain_link == (store_s2 && fifo_s2 == chain_fifo && tail_s2 == chain_addr))
  else $error("fifo %0d: link of this cycle missed", chain_fifo);

  a_last_link :
  assert property (take |=> last_link == $past(link_write && tail_s2 == take_addr))
  else $error("link of the last cycle missed at %0d", chain_addr);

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
    .empty_s2(empty_s2),
    .head_valid(head_valid),
    .imm_valid(imm_valid),
    .tag_s2(tag_s2),
    .tail_s2(tail_s2),
    .tail_of_s2(tail_addr[fifo_s2*ADDR_W+:ADDR_W]),
    .link_write(link_write),
    .take(take),
    .take_addr(take_addr),
    .chain_take(chain_take),
    .chain(chain),
    .chain_fifo(chain_fifo),
    .chain_source_hot(chain_source_hot),
    .chain_class_hot(chain_class_hot),
    .chain_addr(chain_addr),
    .chain_more(chain_more),
    .chain_link(chain_link),
    .last_link(last_link),
    .tail_of_chain(tail_addr[chain_fifo*ADDR_W+:ADDR_W])
);
