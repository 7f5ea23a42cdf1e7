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
    new_le_s2,
    key_s1,
    take_here,
    take_new,
    take_above,
    take_below,
    pop_copy,
    head_copy,
    last_copy,
    below_last_copy,
    s2_copy,
    drop_valid
);

  `include "cvy_defs.vh"

  localparam GROUP_ENTRIES = 4;
  localparam GROUPS = CANQ_DEPTH / GROUP_ENTRIES;
  localparam COPIES = 3;
  localparam TOP = CANQ_DEPTH - 1;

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
  input logic [GROUPS-1:0] new_le_s2;
  input logic [GROUPS*CAN_PRIO_W-1:0] key_s1;
  input logic [CANQ_DEPTH*COPIES-1:0] take_here;
  input logic [CANQ_DEPTH*COPIES-1:0] take_new;
  input logic [TOP*COPIES-1:0] take_above;
  input logic [TOP*COPIES-1:0] take_below;
  input logic [GROUPS-1:0] pop_copy;
  input logic [GROUPS-1:0] head_copy;
  input logic [GROUPS-1:0] last_copy;
  input logic [GROUPS-1:0] below_last_copy;
  input logic [GROUPS-1:0] s2_copy;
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

  // The source each entry takes at this edge, from the insert position.
  // Codes: 0 here, 1 new, 2 above, 3 below.
  function automatic logic [1:0] source(logic [CANQ_DEPTH-1:0] valid,
                                        logic [CANQ_DEPTH*CAN_PRIO_W-1:0] prio,
                                        logic [CAN_PRIO_W-1:0] value, logic insert, logic take,
                                        int entry);
    int count;
    int place;
    count = $countones(valid);
    place = insert ? $countones(le_direct(valid, prio, value)) : count;
    if (take) begin
      if (place > 0) place = place - 1;
      if (entry < place) return 2'd2;
      if (entry == place) return 2'd1;
      return 2'd0;
    end
    if (count == CANQ_DEPTH || entry < place) return 2'd0;
    if (entry == place) return 2'd1;
    return 2'd3;
  endfunction

  function automatic logic [3:0] take_code(logic [1:0] code);
    return 4'b0001 << code;
  endfunction

  // registered selects match the queue they are applied to
  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < CANQ_DEPTH; i++) begin
        for (int c = 0; c < COPIES; c++) begin
          logic [3:0] held;
          held = {
            i > 0 ? take_below[(i-1)*COPIES+c] : 1'b0,
            i < TOP ? take_above[i*COPIES+c] : 1'b0,
            take_new[i*COPIES+c],
            take_here[i*COPIES+c]
          };
          a_take :
          assert (held == take_code(source(q_valid, q_prio, in_prio_s2, in_valid_s2, pop, i)))
          else $error("entry %0d copy %0d takes %b", i, c, held);
        end
      end
    end
  end

  // copies match their sources
  a_pop_copy :
  assert property (@(posedge clk) disable iff (!rst_n) pop_copy == {GROUPS{pop}});

  a_queue_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_copy == {GROUPS{q_valid[0]}} && last_copy == {GROUPS{q_valid[TOP]}} &&
      below_last_copy == {GROUPS{q_valid[TOP-1]}} && s2_copy == {GROUPS{in_valid_s2}});

  // the key copies carry no reset, so the first cycle after reset is left out
  a_key_s1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> key_s1 == {GROUPS{in_valid_s1 ? in_prio_s1 : {CAN_PRIO_W{1'b1}}}});

  // compare of the s2 entry, taken a cycle early, against the s1 entry
  a_new_le :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid_s2 |-> new_le_s2 == {GROUPS{!in_valid_s1 || in_prio_s2 <= in_prio_s1}});

  // no underflow, no overflow
  a_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> q_valid[0]);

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
    .new_le_s2(new_le_s2),
    .key_s1(key_s1),
    .take_here(take_here),
    .take_new(take_new),
    .take_above(take_above),
    .take_below(take_below),
    .pop_copy(pop_copy),
    .head_copy(head_copy),
    .last_copy(last_copy),
    .below_last_copy(below_last_copy),
    .s2_copy(s2_copy),
    .drop_valid(drop_valid)
);
