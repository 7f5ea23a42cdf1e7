module cvy_rel_fv (
    clk,
    arrive,
    dest_pick,
    delayed,
    class_pick,
    source_pick,
    stamp_back,
    stamp_old,
    stamp_any,
    time_advance,
    step,
    step_time
);

  `include "cvy_defs.vh"

  localparam NUM_DELAY_CLASS = 8;
  localparam DELAY_W = 32;
  localparam SERIAL_W = CELL_IDX_W;
  // the unit compares times modulo 2^18 ns, and so does the harness: every
  // difference within the bound stays far below 2^17
  localparam CLOCK_W = 18;
  localparam BACK_W = 15;
  localparam ADVANCE_W = 2;
  localparam [DELAY_W-1:0] DELAY_MIN = 500;
  localparam [DELAY_W-1:0] DELAY_MAX = 20000;
  localparam [CLOCK_W-1:0] LEAD_NS = 150;
  localparam [PORT_W-1:0] LAST_PORT = NUM_PORT - 1;
  // small arrays keep the proof fast; within the bound no fifo fills up
  localparam GROUP_ENTRIES = 8;
  localparam RELEASE_DEPTH = 16;
  localparam HOLD_DEPTH = 32;
  localparam COUNT_W = 4;
  localparam LIST_W = COUNT_W + 6;
  localparam NUM_FIFO = 40;
  localparam DUE_TAG_W = CLOCK_W + EPOCH_W;
  // cycles an entry may stay undelivered once it may leave: the arrival
  // stages and the output register, with room for a few entries ahead of it
  localparam LOST_LIMIT = 12;
  localparam WAIT_W = 8;

  input wire clk;
  input wire arrive;
  input wire [2:0] dest_pick;
  input wire delayed;
  input wire class_pick;
  input wire [1:0] source_pick;
  input wire [BACK_W-1:0] stamp_back;
  input wire stamp_old;
  input wire [CLOCK_W-1:0] stamp_any;
  input wire [ADVANCE_W-1:0] time_advance;
  input wire step;
  input wire [CLOCK_W-1:0] step_time;

  // A few fixed sources, classes and egresses, so that the proof keeps the
  // other calendar fifos and egresses at their reset state: two sources of
  // source group 0, one of group 3, and a source number that no port has.
  localparam [4*PORT_W-1:0] SOURCES = {5'd31, 5'd19, 5'd16, 5'd0};
  localparam [2*DELAY_CLASS_W-1:0] CLASSES = {3'd7, 3'd0};
  localparam [3*PORT_W-1:0] EGRESSES = {5'd19, 5'd6, 5'd0};

  wire [PORT_W-1:0] source = SOURCES[source_pick*PORT_W+:PORT_W];
  wire [DELAY_CLASS_W-1:0] delay_class = CLASSES[class_pick*DELAY_CLASS_W+:DELAY_CLASS_W];
  wire [NUM_PORT-1:0] dest = (dest_pick[0] << EGRESSES[0+:PORT_W]) |
      (dest_pick[1] << EGRESSES[PORT_W+:PORT_W]) | (dest_pick[2] << EGRESSES[2*PORT_W+:PORT_W]);

  // one reset pulse at the start
  reg started = 1'b0;
  wire rst_n = started;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // arbitrary constants, held: the class delays, the two watched entries
  // (first before second) and the watched egress
  reg [NUM_DELAY_CLASS*DELAY_W-1:0] delay_ns;
  reg [SERIAL_W-1:0] first;
  reg [SERIAL_W-1:0] second;
  reg [1:0] port_pick;
  wire [PORT_W-1:0] port = EGRESSES[port_pick*PORT_W+:PORT_W];

  always @(posedge clk) begin
    delay_ns <= delay_ns;
    first <= first;
    second <= second;
    port_pick <= port_pick;
  end

  // time base: one or two ns per cycle as at 600 MHz, and at a step a jump
  // anywhere followed by a new epoch in the next cycle
  reg [CLOCK_W-1:0] now;
  reg [CLOCK_W-1:0] decided_at;
  reg [EPOCH_W-1:0] epoch;
  reg step_pending;
  reg step_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      epoch <= {EPOCH_W{1'b0}};
      step_pending <= 1'b0;
      step_seen <= 1'b0;
    end else begin
      now <= step ? step_time : now + time_advance;
      decided_at <= now;
      step_pending <= step;
      step_seen <= step_seen || step;
      if (step_pending) begin
        epoch <= epoch + 1'b1;
      end
    end
  end

  // outcomes: an end stamp in the past, never older than the last one of
  // the same source in this epoch, or one of the previous epoch
  reg [SERIAL_W-1:0] serial;
  reg [CLOCK_W-1:0] last_stamp[0:(1<<PORT_W)-1];
  reg [(1<<PORT_W)-1:0] sent_in_epoch;
  wire rel_init_done;
  wire [CLOCK_W-1:0] stamp_ns = stamp_old ? stamp_any : now - stamp_back;
  wire [EPOCH_W-1:0] stamp_epoch = stamp_old ? epoch - 1'b1 : epoch;
  wire sta_out_valid = rst_n && rel_init_done && arrive;
  wire [ENQ_W-1:0] sta_out_entry;
  wire [STAMP_W-1:0] sta_out_stamp = {stamp_epoch, {(TIME_W - CLOCK_W) {1'b0}}, stamp_ns};
  wire [CLOCK_W-1:0] stamp_step = stamp_ns - last_stamp[source];
  wire [CLOCK_W-1:0] due_now = stamp_ns + delay_ns[delay_class*DELAY_W+:CLOCK_W];
  wire [CLOCK_W-1:0] lead = due_now - now;

  // the entry carries the time of its decision beside its serial number
  assign sta_out_entry = {
    {(ENQ_W - ENQ_SRC_LSB - PORT_W) {1'b0}},
    source,
    {(ENQ_SRC_LSB - ENQ_HANDLE_LSB - SERIAL_W - CLOCK_W) {1'b0}},
    now,
    serial
  };

  integer index;

  always @(posedge clk) begin
    if (!rst_n) begin
      serial <= {SERIAL_W{1'b0}};
      sent_in_epoch <= {(1 << PORT_W) {1'b0}};
    end else begin
      if (step_pending) begin
        sent_in_epoch <= {(1 << PORT_W) {1'b0}};
      end
      if (sta_out_valid) begin
        serial <= serial + 1'b1;
        if (!stamp_old) begin
          last_stamp[source] <= stamp_ns;
          if (!step_pending) begin
            sent_in_epoch[source] <= 1'b1;
          end
        end
      end
    end
  end

  wire [NUM_PORT-1:0] rel_enq_valid;
  wire [NUM_PORT*ENQ_W-1:0] rel_enq_entry;

  cvy_rel #(
      .GROUP_ENTRIES(GROUP_ENTRIES),
      .RELEASE_DEPTH(RELEASE_DEPTH),
      .HOLD_DEPTH(HOLD_DEPTH)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .rel_init_done(rel_init_done),
      .time_ns({{(TIME_W - CLOCK_W) {1'b0}}, now}),
      .epoch(epoch),
      .cfg_delay_ns(delay_ns),
      .sta_out_valid(sta_out_valid),
      .sta_out_dest(dest),
      .sta_out_entry(sta_out_entry),
      .sta_out_delayed(delayed),
      .sta_out_delay_class(delay_class),
      .sta_out_stamp(sta_out_stamp),
      .rel_enq_valid(rel_enq_valid),
      .rel_enq_entry(rel_enq_entry)
  );

  // the two watched entries as they arrive: held when delayed from a real
  // source with a stamp of the epoch the unit sees one cycle later
  wire [ENQ_W-1:0] port_entry = rel_enq_entry[port*ENQ_W+:ENQ_W];
  wire port_valid = rel_enq_valid[port];
  wire [SERIAL_W-1:0] port_serial = port_entry[ENQ_HANDLE_LSB+:SERIAL_W];

  reg [1:0] seen;
  reg [1:0] pending_hold;
  reg [1:0] held;
  reg [1:0] to_port;
  reg [1:0] stepped;
  reg [1:0] delivered;
  reg [EPOCH_W-1:0] arrival_epoch[0:1];
  reg [PORT_W+DELAY_CLASS_W-1:0] fifo[0:1];
  reg [CLOCK_W-1:0] due[0:1];
  wire [CLOCK_W-1:0] past_due[0:1];
  // an enqueue seen now was decided on the time of the previous cycle
  wire [CLOCK_W-1:0] decided_due[0:1];
  reg [WAIT_W-1:0] waited[0:1];
  wire [SERIAL_W-1:0] watched[0:1];
  wire [1:0] arriving;
  wire [1:0] leaving;
  wire [1:0] eligible;

  assign watched[0] = first;
  assign watched[1] = second;

  genvar slot;
  generate
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_watch
      assign arriving[slot] = sta_out_valid && serial == watched[slot];
      assign leaving[slot] = port_valid && port_serial == watched[slot];
      assign past_due[slot] = now - due[slot];
      assign decided_due[slot] = decided_at - due[slot];
      assign eligible[slot] = seen[slot] && !pending_hold[slot] &&
          (!held[slot] || stepped[slot] || !past_due[slot][CLOCK_W-1]);

      always @(posedge clk) begin
        if (!rst_n) begin
          seen[slot] <= 1'b0;
          pending_hold[slot] <= 1'b0;
          held[slot] <= 1'b0;
          stepped[slot] <= 1'b0;
          delivered[slot] <= 1'b0;
          waited[slot] <= {WAIT_W{1'b0}};
        end else begin
          if (arriving[slot]) begin
            seen[slot] <= 1'b1;
            pending_hold[slot] <= delayed && source <= LAST_PORT;
            to_port[slot] <= dest[port];
            arrival_epoch[slot] <= stamp_epoch;
            fifo[slot] <= {source, delay_class};
            due[slot] <= due_now;
          end
          if (pending_hold[slot]) begin
            pending_hold[slot] <= 1'b0;
            held[slot] <= (arrival_epoch[slot] == epoch);
          end
          if ((seen[slot] || arriving[slot]) && step) begin
            stepped[slot] <= 1'b1;
          end
          if (leaving[slot]) begin
            delivered[slot] <= 1'b1;
          end
          waited[slot] <= (eligible[slot] && to_port[slot] && !delivered[slot] && !leaving[slot]) ?
              waited[slot] + 1'b1 : {WAIT_W{1'b0}};
        end
      end
    end
  endgenerate

  // of two held entries of one source and class, the later never leaves
  // first at an egress that both go to
  wire same_fifo = held[0] && held[1] && fifo[0] == fifo[1] && to_port[0] && to_port[1];

  // The ordering rule, per source group: within an epoch, an entry moved
  // while an entry moved before it is not yet due is due no earlier than
  // it, or it came with less than the lead and that entry is due less than
  // the lead after its decision. The latest due time moved so far stands
  // for every entry moved before. Groups 0 (two sources) and 3 (one source)
  // are watched.
  wire [1:0] move_valid;
  wire [2*DUE_TAG_W-1:0] move_tag;
  wire [2*ENQ_W-1:0] move_entry;
  wire [2*LIST_W-1:0] listed;
  wire [2*COUNT_W-1:0] in_use;
  wire [1:0] move_current;
  wire [1:0] move_after;
  reg [1:0] last_valid;
  reg [DUE_TAG_W-1:0] last_tag[0:1];
  wire [CLOCK_W-1:0] now_ns = u_dut.now_ns;
  wire [EPOCH_W-1:0] now_epoch = u_dut.now_epoch;

  assign move_valid = {u_dut.g_group[3].u_group.move_valid, u_dut.g_group[0].u_group.move_valid};
  assign move_tag   = {u_dut.g_group[3].u_group.move_tag, u_dut.g_group[0].u_group.move_tag};
  assign move_entry = {u_dut.g_group[3].u_group.move_entry, u_dut.g_group[0].u_group.move_entry};

  // every calendar entry is free or counted in one fifo
  function [LIST_W-1:0] total;
    input [NUM_FIFO*COUNT_W-1:0] counts;
    integer fifo_index;
    begin
      total = {LIST_W{1'b0}};
      for (fifo_index = 0; fifo_index < NUM_FIFO; fifo_index = fifo_index + 1) begin
        total = total + {{(LIST_W - COUNT_W) {1'b0}}, counts[fifo_index*COUNT_W+:COUNT_W]};
      end
    end
  endfunction

  assign listed = {
    total(u_dut.g_group[3].u_group.fifo_count), total(u_dut.g_group[0].u_group.fifo_count)
  };
  assign in_use = {
    u_dut.g_group[3].u_group.fresh - u_dut.g_group[3].u_group.recycled_count,
    u_dut.g_group[0].u_group.fresh - u_dut.g_group[0].u_group.recycled_count
  };

  genvar group;
  generate
    for (group = 0; group < 2; group = group + 1) begin : g_order
      wire [DUE_TAG_W-1:0] tag = move_tag[group*DUE_TAG_W+:DUE_TAG_W];
      wire [CLOCK_W-1:0] last_wait = last_tag[group][CLOCK_W-1:0] - now_ns;
      wire [CLOCK_W-1:0] move_step = tag[CLOCK_W-1:0] - last_tag[group][CLOCK_W-1:0];
      wire [CLOCK_W-1:0] decided = move_entry[group*ENQ_W+SERIAL_W+:CLOCK_W];
      wire [CLOCK_W-1:0] last_after_decision = last_tag[group][CLOCK_W-1:0] - decided;
      wire last_pending = last_valid[group] && last_tag[group][DUE_TAG_W-1-:EPOCH_W] == now_epoch &&
          !last_wait[CLOCK_W-1] && last_wait != {CLOCK_W{1'b0}};
      wire overtaken = move_current[group] && last_pending && move_step[CLOCK_W-1];

      assign move_current[group] = move_valid[group] && tag[DUE_TAG_W-1-:EPOCH_W] == now_epoch;
      assign move_after[group]   = !overtaken || last_after_decision < LEAD_NS;

      // forgotten once due, before its due time wraps
      always @(posedge clk) begin
        if (!rst_n) begin
          last_valid[group] <= 1'b0;
        end else if (move_current[group] && !overtaken) begin
          last_valid[group] <= 1'b1;
          last_tag[group]   <= tag;
        end else if (!last_pending) begin
          last_valid[group] <= 1'b0;
        end
      end
    end
  endgenerate

`ifdef FORMAL
  always @(*) begin
    assume (first < second);
    assume (port_pick < 3);
    assume (step || time_advance == 2'd1 || time_advance == 2'd2);
    // time steps are rare, one within the bound
    assume (!step || !step_seen);
`ifdef FV_LOST
    assume (!step);
    assume (!stamp_old);
`endif
    for (index = 0; index < NUM_DELAY_CLASS; index = index + 1) begin
      assume (delay_ns[index*DELAY_W+:DELAY_W] >= DELAY_MIN);
      assume (delay_ns[index*DELAY_W+:DELAY_W] <= DELAY_MAX);
    end
    if (sta_out_valid) begin
      assume (dest != {NUM_PORT{1'b0}});
      assume (stamp_old ? !sent_in_epoch[source] : (!sent_in_epoch[source] ||
                                                   !stamp_step[CLOCK_W-1]));
`ifdef FV_LOST
      // the lost bound counts from the due time, so decisions keep the lead
      assume (!delayed || stamp_old || step_pending || (!lead[CLOCK_W-1] && lead >= LEAD_NS));
`endif
    end
  end

  always @(*) begin
    if (rst_n) begin
`ifdef FV_REACH
      c_order_0 : cover (g_order[0].last_pending && move_current[0]);
      c_order_3 : cover (g_order[1].last_pending && move_current[1]);
      c_late_0 : cover (g_order[0].overtaken);
      c_step_release : cover (leaving[0] && held[0] && stepped[0]);
`elsif FV_LOST
      p_not_lost_0 : assert (waited[0] < LOST_LIMIT);
      p_not_lost_1 : assert (waited[1] < LOST_LIMIT);
`else
      p_once_0 : assert (!leaving[0] || (seen[0] && to_port[0] && !delivered[0]));
      p_once_1 : assert (!leaving[1] || (seen[1] && to_port[1] && !delivered[1]));
      p_not_early_0 : assert (!(leaving[0] && held[0] && !stepped[0]) || !decided_due[0][CLOCK_W-1]);
      p_not_early_1 : assert (!(leaving[1] && held[1] && !stepped[1]) || !decided_due[1][CLOCK_W-1]);
      p_in_order : assert (!(leaving[1] && same_fifo) || delivered[0]);
      p_due_order_0 : assert (move_after[0]);
      p_due_order_3 : assert (move_after[1]);
      p_conserved_0 :
      assert (listed[0+:LIST_W] == {{(LIST_W - COUNT_W) {1'b0}}, in_use[0+:COUNT_W]});
      p_conserved_3 :
      assert (listed[LIST_W+:LIST_W] == {{(LIST_W - COUNT_W) {1'b0}}, in_use[COUNT_W+:COUNT_W]});
`endif
    end
  end
`else
  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_once_0 :
  assert property (leaving[0] |-> seen[0] && to_port[0] && !delivered[0]);
  a_once_1 :
  assert property (leaving[1] |-> seen[1] && to_port[1] && !delivered[1]);
  a_not_early_0 :
  assert property (leaving[0] && held[0] && !stepped[0] |-> !decided_due[0][CLOCK_W-1]);
  a_not_early_1 :
  assert property (leaving[1] && held[1] && !stepped[1] |-> !decided_due[1][CLOCK_W-1]);
  a_in_order :
  assert property (leaving[1] && same_fifo |-> delivered[0]);
  a_not_lost_0 :
  assert property (waited[0] < LOST_LIMIT);
  a_not_lost_1 :
  assert property (waited[1] < LOST_LIMIT);
`endif

endmodule

module cvy_rel_group_fv (
    clk,
    request,
    fifo_pick,
    lead_extra,
    late,
    lead_short,
    time_advance,
    step,
    ready
);

  `include "cvy_defs.vh"

  // Eight calendar fifos and entries instead of 40 and 1,024 keep the proof
  // fast; the tree then has two stages instead of three.
  localparam NUM_ENTRY = 8;
  localparam ADDR_W = 3;
  localparam COUNT_W = ADDR_W + 1;
  localparam NUM_FIFO = 8;
  localparam FIFO_W = 3;
  localparam LIST_W = COUNT_W + FIFO_W;
  localparam DUE_W = 18;
  localparam DUE_TAG_W = DUE_W + EPOCH_W;
  localparam SERIAL_W = 8;
  // The store lead bounds every entry moved earlier, whatever the pace of
  // the time, so the time may advance up to 31 ns a cycle here and entries
  // come due within the bound.
  localparam ADVANCE_W = 5;
  // the unit offers an entry two cycles after it arrives with the lead of
  // 150 ns, at 600 MHz
  localparam [DUE_W-1:0] STORE_LEAD_NS = 148;
  // the mover takes no entry earlier than this before its due time
  localparam [DUE_W-1:0] WINDOW_NS = 128;
  // four of the fifos, so that heads of several compete
  localparam [4*FIFO_W-1:0] FIFOS = {3'd7, 3'd5, 3'd1, 3'd0};

  input wire clk;
  input wire request;
  input wire [1:0] fifo_pick;
  input wire [3:0] lead_extra;
  input wire late;
  input wire [7:0] lead_short;
  input wire [ADVANCE_W-1:0] time_advance;
  input wire step;
  input wire ready;

  reg  started = 1'b0;
  wire rst_n = started;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // time base and epoch as the time stage of the unit shows them
  reg [DUE_W-1:0] now_ns;
  reg [EPOCH_W-1:0] now_epoch;
  reg step_seen;
  wire [DUE_W-1:0] now_next = now_ns + {{(DUE_W - ADVANCE_W) {1'b0}}, time_advance};

  always @(posedge clk) begin
    if (!rst_n) begin
      now_epoch <= {EPOCH_W{1'b0}};
      step_seen <= 1'b0;
    end else begin
      now_ns <= now_next;
      step_seen <= step_seen || step;
      if (step) begin
        now_epoch <= now_epoch + 1'b1;
      end
    end
  end

  // An arrival names its fifo a cycle before it is stored, with a due time
  // no earlier than the last one of the same fifo in its epoch. The lead
  // holds against the time of the store cycle, or a late arrival is due
  // between 128 ns before and 127 ns after that time.
  wire [FIFO_W-1:0] arrival_fifo = FIFOS[fifo_pick*FIFO_W+:FIFO_W];
  wire [DUE_W-1:0] arrival_lead = late ? {{(DUE_W - 8) {lead_short[7]}}, lead_short} :
      STORE_LEAD_NS + {{(DUE_W - 4) {1'b0}}, lead_extra};
  wire [DUE_W-1:0] arrival_due = now_next + arrival_lead;
  reg arrival_valid;
  reg [FIFO_W-1:0] store_fifo;
  reg [DUE_TAG_W-1:0] store_tag;
  reg [DUE_W-1:0] store_time;
  reg [SERIAL_W-1:0] serial;
  reg [DUE_W-1:0] last_due[0:3];
  reg [3:0] last_valid_fifo;
  reg [1:0] store_pick;
  wire free_valid;
  wire store = arrival_valid && free_valid;
  wire [DUE_W-1:0] due_step = arrival_due - last_due[fifo_pick];

  always @(posedge clk) begin
    if (!rst_n) begin
      arrival_valid <= 1'b0;
      serial <= {SERIAL_W{1'b0}};
      last_valid_fifo <= 4'b0;
    end else begin
      arrival_valid <= request;
      store_fifo <= arrival_fifo;
      store_pick <= fifo_pick;
      store_tag <= {now_epoch, arrival_due};
      store_time <= now_next;
      if (request) begin
        last_due[fifo_pick] <= arrival_due;
        last_valid_fifo[fifo_pick] <= 1'b1;
      end
      if (step) begin
        last_valid_fifo <= 4'b0;
      end
      if (store) begin
        serial <= serial + 1'b1;
      end
    end
  end

  wire move_valid;
  wire [DUE_TAG_W-1:0] move_tag;
  wire [NUM_PORT-1:0] move_dest;
  wire [ENQ_W-1:0] move_entry;

  cvy_rel_group #(
      .NUM_ENTRY(NUM_ENTRY),
      .NUM_FIFO (NUM_FIFO)
  ) u_group (
      .clk(clk),
      .rst_n(rst_n),
      .now_ns(now_ns),
      .now_epoch(now_epoch),
      .free_valid(free_valid),
      .arrival_fifo(arrival_fifo),
      .store(store),
      .store_fifo(store_fifo),
      .store_tag(store_tag),
      .store_dest({{(NUM_PORT - 1) {1'b0}}, 1'b1}),
      .store_entry({{(ENQ_W - SERIAL_W - 2 - DUE_W) {1'b0}}, store_time, store_pick, serial}),
      .move_ready(ready),
      .move_valid(move_valid),
      .move_tag(move_tag),
      .move_dest(move_dest),
      .move_entry(move_entry)
  );

  // The ordering rule: within an epoch, an entry moved while an entry moved
  // before it is not yet due is due no earlier than it, or that entry is
  // due less than the window after the moved one was stored. The latest due
  // time moved so far stands for every entry moved before.
  reg last_valid;
  reg [DUE_TAG_W-1:0] last_tag;
  wire [DUE_W-1:0] move_stored_at = move_entry[SERIAL_W+2+:DUE_W];
  wire [DUE_W-1:0] last_wait = last_tag[DUE_W-1:0] - now_ns;
  wire [DUE_W-1:0] move_step = move_tag[DUE_W-1:0] - last_tag[DUE_W-1:0];
  wire [DUE_W-1:0] last_after_store = last_tag[DUE_W-1:0] - move_stored_at;
  wire move_current = move_valid && move_tag[DUE_TAG_W-1-:EPOCH_W] == now_epoch;
  wire last_pending = last_valid && last_tag[DUE_TAG_W-1-:EPOCH_W] == now_epoch &&
      !last_wait[DUE_W-1] && last_wait != {DUE_W{1'b0}};
  wire overtaken = move_current && last_pending && move_step[DUE_W-1];
  wire in_order = !overtaken || last_after_store < WINDOW_NS;

  // forgotten once due, before its due time wraps
  always @(posedge clk) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
    end else if (move_current && !overtaken) begin
      last_valid <= 1'b1;
      last_tag   <= move_tag;
    end else if (!last_pending) begin
      last_valid <= 1'b0;
    end
  end

  // entries of one fifo leave in the order they were stored, each once
  wire [1:0] move_pick = move_entry[SERIAL_W+:2];
  wire [SERIAL_W-1:0] move_serial = move_entry[SERIAL_W-1:0];
  reg [3:0] moved_any;
  reg [SERIAL_W-1:0] moved_last[0:3];
  wire [SERIAL_W-1:0] serial_step = move_serial - moved_last[move_pick];
  wire fifo_order = !move_valid || !moved_any[move_pick] ||
      (serial_step != {SERIAL_W{1'b0}} && !serial_step[SERIAL_W-1]);
  wire [SERIAL_W-1:0] serial_age = serial - move_serial;
  wire stored_before = !move_valid || (serial_age != {SERIAL_W{1'b0}} && !serial_age[SERIAL_W-1]);

  always @(posedge clk) begin
    if (!rst_n) begin
      moved_any <= 4'b0;
    end else if (move_valid) begin
      moved_any[move_pick]  <= 1'b1;
      moved_last[move_pick] <= move_serial;
    end
  end

  // every calendar entry is free or counted in one fifo
  integer fifo_index;
  reg [LIST_W-1:0] listed;

  always @(*) begin
    listed = {LIST_W{1'b0}};
    for (fifo_index = 0; fifo_index < NUM_FIFO; fifo_index = fifo_index + 1) begin
      listed = listed + {{(LIST_W - COUNT_W) {1'b0}}, u_group.fifo_count[fifo_index*COUNT_W+:COUNT_W]};
    end
  end

  wire [COUNT_W-1:0] in_use = u_group.fresh - u_group.recycled_count;
  wire conserved = (listed == {{(LIST_W - COUNT_W) {1'b0}}, in_use});

`ifdef FORMAL
  always @(*) begin
    assume (!step || !step_seen);
    if (request) begin
      assume (!last_valid_fifo[fifo_pick] || !due_step[DUE_W-1]);
    end
  end

  always @(*) begin
    if (rst_n) begin
`ifdef FV_REACH
      c_order : cover (move_current && last_pending);
      c_late_behind : cover (overtaken);
      c_chain : cover (u_group.chain);
`else
      p_due_order : assert (in_order);
      p_fifo_order : assert (fifo_order);
      p_stored_before : assert (stored_before);
      p_conserved : assert (conserved);
`endif
    end
  end
`endif

endmodule
