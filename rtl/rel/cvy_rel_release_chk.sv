module cvy_rel_release_chk (
    clk,
    rst_n,
    time_ns,
    epoch,
    push,
    pop,
    ready,
    slots,
    head_tag,
    count
);

  parameter DEPTH = 256;

  localparam COUNT_W = $clog2(DEPTH) + 1;
  localparam DUE_W = 18;
  localparam EPOCH_W = 2;

  input wire clk;
  input wire rst_n;
  input wire [DUE_W-1:0] time_ns;
  input wire [EPOCH_W-1:0] epoch;
  input wire push;
  input wire pop;
  input wire ready;
  input wire [1:0] slots;
  input wire [DUE_W+EPOCH_W-1:0] head_tag;
  input wire [COUNT_W-1:0] count;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ready is formed a cycle ahead; here it is checked against the head and
  // the time of the last cycle
  logic [  DUE_W-1:0] now_ns;
  logic [EPOCH_W-1:0] now_epoch;

  always_ff @(posedge clk) begin
    now_ns <= time_ns;
    now_epoch <= epoch;
  end

  wire [DUE_W-1:0] past_due = now_ns - head_tag[DUE_W-1:0];
  wire head_due = (head_tag[DUE_W+:EPOCH_W] != now_epoch) || !past_due[DUE_W-1];

  a_ready_exact :
  assert property (ready == (slots != 2'd0 && head_due))
  else $error("release ready %0b, head due %0d at %0d", ready, head_tag[DUE_W-1:0], now_ns);

  a_no_overflow :
  assert property (push && !pop |-> count < DEPTH)
  else $error("push into a full release fifo");

  a_pop_ready :
  assert property (pop |-> ready)
  else $error("release before the head is due");

  a_ready_counted :
  assert property (ready |-> count != 0);

  c_full_turn :
  cover property (push && pop && count > 2);

endmodule

bind cvy_rel_release cvy_rel_release_chk #(
    .DEPTH(DEPTH)
) u_cvy_rel_release_chk (
    .clk(clk),
    .rst_n(rst_n),
    .time_ns(time_ns),
    .epoch(epoch),
    .push(push),
    .pop(pop),
    .ready(ready),
    .slots(slots),
    .head_tag(head_slot ? slot1[ENQ_W+:DUE_TAG_W] : slot0[ENQ_W+:DUE_TAG_W]),
    .count(count)
);
