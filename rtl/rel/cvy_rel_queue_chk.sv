module cvy_rel_queue_chk (
    clk,
    rst_n,
    now_ns,
    now_epoch,
    push,
    push_tag,
    pop,
    head_valid,
    take,
    offer_select,
    offer_valid,
    count
);

  `include "cvy_defs.vh"

  parameter DEPTH = 64;

  localparam COUNT_W = $clog2(DEPTH) + 1;
  localparam DUE_W = 18;
  localparam DUE_TAG_W = DUE_W + EPOCH_W;

  input wire clk;
  input wire rst_n;
  input wire [DUE_W-1:0] now_ns;
  input wire [EPOCH_W-1:0] now_epoch;
  input wire push;
  input wire [DUE_TAG_W-1:0] push_tag;
  input wire pop;
  input wire head_valid;
  input wire take;
  input wire [1:0] offer_select;
  input wire [1:0] offer_valid;
  input wire [COUNT_W-1:0] count;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_no_overflow :
  assert property (push && !pop |-> count < DEPTH)
  else $error("push into a full release fifo");

  a_pop_head :
  assert property (pop |-> head_valid)
  else $error("release fifo popped without a head");

  a_take_offer :
  assert property (take |-> (offer_select & offer_valid) != 2'b00)
  else $error("release fifo taken without an offer");

  a_take_popped :
  assert property (take |=> pop);

  a_select_one_hot :
  assert property (offer_select == 2'b01 || offer_select == 2'b10);

  // release order: within the current epoch, an entry pushed behind one
  // that is not yet due is due no earlier than it
  logic last_valid;
  logic [DUE_TAG_W-1:0] last_tag;
  wire [DUE_W-1:0] last_wait = last_tag[DUE_W-1:0] - now_ns;
  wire [DUE_W-1:0] push_step = push_tag[DUE_W-1:0] - last_tag[DUE_W-1:0];
  wire last_pending = last_valid && last_tag[DUE_TAG_W-1-:EPOCH_W] == now_epoch &&
      !last_wait[DUE_W-1] && last_wait != '0;

  // An epoch value comes back after four steps, so the last entry is
  // forgotten at every step.
  logic [EPOCH_W-1:0] last_epoch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_epoch <= '0;
    end else begin
      last_epoch <= now_epoch;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
      last_tag   <= '0;
    end else if (push) begin
      last_valid <= 1'b1;
      last_tag   <= push_tag;
    end else if (now_epoch != last_epoch) begin
      last_valid <= 1'b0;
    end
  end

  a_due_order :
  assert property (push && last_pending && push_tag[DUE_TAG_W-1-:EPOCH_W] == now_epoch |-> !push_step[DUE_W-1])
  else
    $error(
        "release fifo receives due %0d behind due %0d",
        $sampled(
            push_tag[DUE_W-1:0]
        ),
        $sampled(
            last_tag[DUE_W-1:0]
        )
    );

  c_behind_pending :
  cover property (push && last_pending);

endmodule

bind cvy_rel_queue cvy_rel_queue_chk #(
    .DEPTH(DEPTH)
) u_cvy_rel_queue_chk (
    .clk(clk),
    .rst_n(rst_n),
    .now_ns(now_ns),
    .now_epoch(now_epoch),
    .push(push),
    .push_tag(push_tag),
    .pop(pop),
    .head_valid(head_valid),
    .take(take),
    .offer_select(offer_select),
    .offer_valid(offer_valid),
    .count(count)
);
