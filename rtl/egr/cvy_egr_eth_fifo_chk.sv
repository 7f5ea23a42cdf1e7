module cvy_egr_eth_fifo_chk #(
    parameter DEPTH = 8,
    parameter WIDTH = 32,
    parameter SLOT_HEAD = 0
) (
    clk,
    rst_n,
    push,
    pop,
    head_valid,
    head_data,
    count,
    full
);

  input logic clk;
  input logic rst_n;
  input logic push;
  input logic pop;
  input logic head_valid;
  input logic [WIDTH-1:0] head_data;
  input logic [$clog2(DEPTH):0] count;
  input logic full;

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid);

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH);

  a_head_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> count != 0);

  // the head holds until it is popped
  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid && !pop |=> head_valid && $stable(
      head_data
  ));

  // slot head: the copies follow their flags, and no read lands on an entry still staged
  if (SLOT_HEAD) begin : g_slot_chk
    localparam GROUPS = (WIDTH + 15) / 16;

    a_sel_copies :
    assert property (@(posedge clk) disable iff (!rst_n)
        g_slots.rd_sel_copy == {GROUPS{g_slots.rd_sel}});

    a_free_copies :
    assert property (@(posedge clk) disable iff (!rst_n)
        g_slots.slot0_free == {GROUPS{!g_slots.slot_valid[0]}} &&
        g_slots.slot1_free == {GROUPS{!g_slots.slot_valid[1]}});

    // an entry held in the read register while both slots are full stays there
    a_held_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        g_slots.staged && !g_slots.move |=> $stable(u_ram.rd_data));

    a_move_to_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        g_slots.move |-> !g_slots.slot_valid[g_slots.wr_sel]);

    a_head_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        g_slots.slot_valid != 2'b00 |-> g_slots.slot_valid[g_slots.rd_sel]);
  end

endmodule

bind cvy_egr_eth_fifo cvy_egr_eth_fifo_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH),
    .SLOT_HEAD(SLOT_HEAD)
) u_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .pop(pop),
    .head_valid(head_valid),
    .head_data(head_data),
    .count(count),
    .full(full)
);
