module cvy_rel_chk (
    clk,
    rst_n,
    rel_init_done,
    time_ns,
    epoch,
    cfg_delay_ns,
    sta_out_valid,
    sta_out_dest,
    sta_out_entry,
    sta_out_delayed,
    sta_out_delay_class,
    sta_out_stamp,
    sta_out_epoch,
    move_valid,
    move_dest,
    move_entry,
    rel_enq_valid,
    rel_enq_entry
);

  `include "cvy_defs.vh"

  localparam DUE_W = 18;
  localparam DELAY_W = 32;
  localparam NUM_GROUP = 4;
  localparam [DUE_W-1:0] LEAD_NS = 150;
  localparam [DUE_W-1:0] STEP_MAX_NS = 7;
  localparam LATE_SLOTS = 16;
  localparam SLOT_W = $clog2(LATE_SLOTS);
  // cycles from a move until the entry can be in the enqueue register, and one more
  localparam OFFER_CYCLES = 6;
  localparam AGE_W = 3;

  input wire clk;
  input wire rst_n;
  input wire rel_init_done;
  input wire [DUE_W-1:0] time_ns;
  input wire [EPOCH_W-1:0] epoch;
  input wire [DELAY_CLASSES*DELAY_W-1:0] cfg_delay_ns;
  input wire sta_out_valid;
  input wire [NUM_PORT-1:0] sta_out_dest;
  input wire [ENQ_W-1:0] sta_out_entry;
  input wire sta_out_delayed;
  input wire [DELAY_CLASS_W-1:0] sta_out_delay_class;
  input wire [DUE_W-1:0] sta_out_stamp;
  input wire [EPOCH_W-1:0] sta_out_epoch;
  input wire [NUM_GROUP-1:0] move_valid;
  input wire [NUM_GROUP*NUM_PORT-1:0] move_dest;
  input wire [NUM_GROUP*ENQ_W-1:0] move_entry;
  input wire [NUM_PORT-1:0] rel_enq_valid;
  input wire [NUM_PORT*ENQ_W-1:0] rel_enq_entry;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_init_stays :
  assert property (rel_init_done |=> rel_init_done);

  a_outcome_has_dest :
  assert property (sta_out_valid |-> sta_out_dest != '0)
  else $error("accepted outcome without a destination");

  // Lead of a held outcome. One that comes with less than the lead, or past
  // its due time, is accepted and followed to every destination.
  wire [DUE_W-1:0] due = sta_out_stamp[DUE_W-1:0] +
      cfg_delay_ns[sta_out_delay_class*DELAY_W+:DUE_W];
  wire [DUE_W-1:0] lead = due - time_ns;
  wire [PORT_W-1:0] source = sta_out_entry[ENQ_SRC_LSB+:PORT_W];
  wire held = sta_out_valid && sta_out_delayed && sta_out_epoch == epoch && source < NUM_PORT;
  wire late = held && (lead[DUE_W-1] || lead < LEAD_NS);

  c_late :
  cover property (late);

  c_past_due :
  cover property (late && (lead[DUE_W-1] || lead == '0));

  // Late entries. Each is checked at every destination until it has left:
  // never twice, never before its due time once it went through the
  // calendar, and, once moved and past its decision time plus the lead, it
  // keeps its egress busy until it leaves. An entry that waits longer has
  // been kept behind an entry due after that time.
  logic [LATE_SLOTS-1:0] slot_valid;
  logic [LATE_SLOTS-1:0] slot_moved;
  logic [ENQ_W-1:0] slot_entry[LATE_SLOTS];
  logic [NUM_PORT-1:0] slot_waiting[LATE_SLOTS];
  logic [DUE_W-1:0] slot_due[LATE_SLOTS];
  logic [DUE_W-1:0] slot_bound[LATE_SLOTS];
  logic [AGE_W-1:0] slot_age[LATE_SLOTS];
  logic [DUE_W-1:0] time_last;
  logic [EPOCH_W-1:0] epoch_last;
  logic [NUM_PORT-1:0] overdue_last;
  logic [NUM_PORT-1:0] overdue;
  logic [NUM_PORT-1:0] twice;
  logic [NUM_PORT-1:0] early;
  logic [NUM_PORT-1:0] leaving[LATE_SLOTS];
  logic [LATE_SLOTS-1:0] moving;
  logic slot_free;
  logic [SLOT_W-1:0] free_slot;

  // held entries are released at once at a time step, so tracking stops there
  wire [DUE_W-1:0] time_advance = time_ns - time_last;
  wire jump = time_advance > STEP_MAX_NS || epoch != epoch_last;

  always_comb begin
    overdue = '0;
    twice = '0;
    early = '0;
    slot_free = 1'b0;
    free_slot = '0;
    for (int slot = LATE_SLOTS - 1; slot >= 0; slot--) begin
      logic [DUE_W-1:0] past_due;
      logic [DUE_W-1:0] past_bound;

      past_due = time_ns - slot_due[slot];
      past_bound = time_ns - slot_bound[slot];
      moving[slot] = 1'b0;
      for (int mover = 0; mover < NUM_GROUP; mover++) begin
        moving[slot] |= move_valid[mover] && move_entry[mover*ENQ_W+:ENQ_W] == slot_entry[slot];
      end
      for (int port = 0; port < NUM_PORT; port++) begin
        leaving[slot][port] = slot_valid[slot] && rel_enq_valid[port] &&
            rel_enq_entry[port*ENQ_W+:ENQ_W] == slot_entry[slot];
      end
      if (slot_valid[slot]) begin
        twice |= leaving[slot] & ~slot_waiting[slot];
        if (slot_moved[slot] && past_due[DUE_W-1]) early |= leaving[slot];
        if (slot_moved[slot] && slot_age[slot] == AGE_W'(OFFER_CYCLES) && !past_bound[DUE_W-1]) begin
          overdue |= slot_waiting[slot] & ~leaving[slot];
        end
      end else begin
        slot_free = 1'b1;
        free_slot = SLOT_W'(slot);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid <= '0;
      slot_moved <= '0;
      time_last <= '0;
      epoch_last <= '0;
      overdue_last <= '0;
    end else begin
      time_last <= time_ns;
      epoch_last <= epoch;
      overdue_last <= jump ? '0 : overdue;
      for (int slot = 0; slot < LATE_SLOTS; slot++) begin
        if (moving[slot] && !slot_moved[slot]) begin
          slot_moved[slot] <= 1'b1;
          slot_age[slot]   <= '0;
        end else if (slot_age[slot] != AGE_W'(OFFER_CYCLES)) begin
          slot_age[slot] <= slot_age[slot] + 1'b1;
        end
        slot_waiting[slot] <= slot_waiting[slot] & ~leaving[slot];
        if ((slot_waiting[slot] & ~leaving[slot]) == '0 || jump) slot_valid[slot] <= 1'b0;
      end
      if (late && slot_free && !jump) begin
        slot_valid[free_slot] <= 1'b1;
        slot_moved[free_slot] <= 1'b0;
        slot_entry[free_slot] <= sta_out_entry;
        slot_waiting[free_slot] <= sta_out_dest;
        slot_due[free_slot] <= due;
        slot_bound[free_slot] <= time_ns + LEAD_NS;
      end
    end
  end

  a_late_once :
  assert property (twice == '0)
  else $error("late entry enqueued twice at egresses %h", $sampled(twice));

  a_late_not_early :
  assert property (early == '0)
  else $error("late entry released before its due time at egresses %h", $sampled(early));

  a_late_bound :
  assert property ((overdue_last & ~rel_enq_valid) == '0)
  else
    $error(
        "late entry waits past its decision time plus the lead at idle egresses %h",
        $sampled(
            overdue_last & ~rel_enq_valid
        )
    );

  c_late_tracked_full :
  cover property (late && !slot_free);

  genvar group;
  generate
    for (group = 0; group < NUM_GROUP; group = group + 1) begin : g_group
      a_move_has_dest :
      assert property (move_valid[group] |-> move_dest[group*NUM_PORT+:NUM_PORT] != '0)
      else $error("moved entry without a destination");
    end
  endgenerate

endmodule

bind cvy_rel cvy_rel_chk u_cvy_rel_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rel_init_done(rel_init_done),
    .time_ns(time_ns[17:0]),
    .epoch(epoch),
    .cfg_delay_ns(cfg_delay_ns),
    .sta_out_valid(sta_out_valid),
    .sta_out_dest(sta_out_dest),
    .sta_out_entry(sta_out_entry),
    .sta_out_delayed(sta_out_delayed),
    .sta_out_delay_class(sta_out_delay_class),
    .sta_out_stamp(sta_out_stamp[17:0]),
    .sta_out_epoch(sta_out_stamp[65:64]),
    .move_valid(move_valid),
    .move_dest(move_dest),
    .move_entry(move_entry),
    .rel_enq_valid(rel_enq_valid),
    .rel_enq_entry(rel_enq_entry)
);
