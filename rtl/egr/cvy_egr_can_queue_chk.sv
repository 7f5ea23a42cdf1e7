module cvy_egr_can_queue_chk (
    clk,
    rst_n,
    pop,
    q_valid,
    q_prio,
    q_handle,
    in_valid_s1,
    in_prio_s1,
    in_valid_s2,
    in_prio_s2,
    in_handle_s2,
    in_flags_s2,
    le_s2,
    ins_s2,
    drop_valid
);

  `include "cvy_defs.vh"

  localparam LOW_W = CAN_PRIO_W / 2;
  localparam HIGH_W = CAN_PRIO_W - LOW_W;
  localparam FLAG_BITS = 3;

  input logic clk;
  input logic rst_n;
  input logic pop;
  input logic [CANQ_DEPTH-1:0] q_valid;
  input logic [CANQ_DEPTH*CAN_PRIO_W-1:0] q_prio;
  input logic [CANQ_DEPTH*CELL_IDX_W-1:0] q_handle;
  input logic in_valid_s1;
  input logic [CAN_PRIO_W-1:0] in_prio_s1;
  input logic in_valid_s2;
  input logic [CAN_PRIO_W-1:0] in_prio_s2;
  input logic [CELL_IDX_W-1:0] in_handle_s2;
  input logic [FLAG_BITS-1:0] in_flags_s2;
  input logic [CANQ_DEPTH-1:0] le_s2;
  input logic ins_s2;
  input logic drop_valid;

  function automatic logic [CAN_PRIO_W-1:0] prio_at(int i);
    return q_prio[i*CAN_PRIO_W+:CAN_PRIO_W];
  endfunction

  function automatic logic [CELL_IDX_W-1:0] handle_at(int i);
    return q_handle[i*CELL_IDX_W+:CELL_IDX_W];
  endfunction

  // assertion arguments are sampled, so the queue is passed in
  function automatic logic sorted(logic [CANQ_DEPTH-1:0] valid,
                                  logic [CANQ_DEPTH*CAN_PRIO_W-1:0] prio);
    for (int i = 0; i < CANQ_DEPTH - 1; i++) begin
      if (valid[i+1] && (prio[i*CAN_PRIO_W+:CAN_PRIO_W] > prio[(i+1)*CAN_PRIO_W+:CAN_PRIO_W]))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic [CANQ_DEPTH-1:0] le_direct(logic [CANQ_DEPTH-1:0] valid,
                                                      logic [CANQ_DEPTH*CAN_PRIO_W-1:0] prio,
                                                      logic [CAN_PRIO_W-1:0] value);
    logic [CANQ_DEPTH-1:0] le;
    for (int i = 0; i < CANQ_DEPTH; i++) begin
      le[i] = valid[i] && (prio[i*CAN_PRIO_W+:CAN_PRIO_W] <= value);
    end
    return le;
  endfunction

  // occupancy is a run from the head
  a_valid_run :
  assert property (@(posedge clk) disable iff (!rst_n) (q_valid & (q_valid + 1'b1)) == '0);

  // order from the head
  a_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) sorted(q_valid, q_prio));

  // pipelined compare matches the queue it is applied to
  a_le_current :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid_s2 |-> le_s2 == le_direct(
      q_valid, q_prio, in_prio_s2
  ));

  // flags of the s2 entry, taken a cycle early, against the s1 entry
  a_flags_s2 :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid_s2 && in_valid_s1 |-> in_flags_s2 == {
      in_prio_s2[LOW_W+:HIGH_W] < in_prio_s1[LOW_W+:HIGH_W],
      in_prio_s2[LOW_W+:HIGH_W] == in_prio_s1[LOW_W+:HIGH_W],
      in_prio_s2[0+:LOW_W] <= in_prio_s1[0+:LOW_W]
  });

  // no underflow, no overflow
  a_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> q_valid[0]);

  a_ins_room :
  assert property (@(posedge clk) disable iff (!rst_n) ins_s2 |-> !q_valid[CANQ_DEPTH-1] || pop);

  a_drop_full :
  assert property (@(posedge clk) disable iff (!rst_n) drop_valid |-> q_valid[CANQ_DEPTH-1] && !pop);

  // Shadow queue kept by a plain sorted insert. It checks every entry,
  // including first-in first-out order among equal values.
  typedef struct packed {
    logic [CAN_PRIO_W-1:0] prio;
    logic [CELL_IDX_W-1:0] handle;
  } entry_t;

  entry_t shadow[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow.delete();
    end else begin
      a_shadow_count :
      assert ($countones(q_valid) == shadow.size())
      else $error("queue holds %0d entries, shadow %0d", $countones(q_valid), shadow.size());

      for (int i = 0; i < shadow.size() && i < CANQ_DEPTH; i++) begin
        a_shadow_entry :
        assert (prio_at(i) == shadow[i].prio && handle_at(i) == shadow[i].handle)
        else
          $error(
              "entry %0d is %h/%h, shadow %h/%h",
              i,
              prio_at(
                  i
              ),
              handle_at(
                  i
              ),
              shadow[i].prio,
              shadow[i].handle
          );
      end

      if (pop && shadow.size() > 0) begin
        void'(shadow.pop_front());
      end

      if (in_valid_s2) begin
        a_shadow_drop :
        assert (drop_valid == (shadow.size() == CANQ_DEPTH))
        else $error("drop %0b with %0d entries left", drop_valid, shadow.size());

        if (shadow.size() < CANQ_DEPTH) begin
          int pos;
          pos = shadow.size();
          for (int i = 0; i < shadow.size(); i++) begin
            if (shadow[i].prio > in_prio_s2) begin
              pos = i;
              break;
            end
          end
          shadow.insert(pos, '{prio: in_prio_s2, handle: in_handle_s2});
        end
      end
    end
  end

endmodule

bind cvy_egr_can_queue cvy_egr_can_queue_chk u_queue_chk (
    .clk(clk),
    .rst_n(rst_n),
    .pop(pop),
    .q_valid(q_valid),
    .q_prio(q_prio),
    .q_handle(q_handle),
    .in_valid_s1(in_valid_s1),
    .in_prio_s1(in_prio_s1),
    .in_valid_s2(in_valid_s2),
    .in_prio_s2(in_prio_s2),
    .in_handle_s2(in_handle_s2),
    .in_flags_s2(in_flags_s2),
    .le_s2(le_s2),
    .ins_s2(ins_s2),
    .drop_valid(drop_valid)
);
