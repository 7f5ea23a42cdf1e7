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
  localparam ADVANCE_W = 3;
  localparam [DELAY_W-1:0] DELAY_MIN = 500;
  localparam [DELAY_W-1:0] DELAY_MAX = 20000;
  localparam [PORT_W-1:0] LAST_PORT = NUM_PORT - 1;
  // cycles an entry may stay undelivered once it is due: the arrival
  // stages, the minimum tree, the move, the release fifo and the output
  // register, with room for a few entries ahead of it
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
  // other calendar fifos and egresses at their reset state: the first and
  // last port, one in between, and a source number that no port has.
  localparam [4*PORT_W-1:0] SOURCES = {5'd31, 5'd19, 5'd6, 5'd0};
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

  // time base: a few ns per cycle, and at a step a jump anywhere followed
  // by a new epoch in the next cycle
  reg [CLOCK_W-1:0] now;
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
      step_pending <= step;
      step_seen <= step_seen || step;
      if (step_pending) begin
        epoch <= epoch + 1'b1;
      end
    end
  end

  // outcomes: an end stamp a little in the past, never older than the last
  // one of the same source in this epoch, or one of the previous epoch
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

  assign sta_out_entry = {
    {(ENQ_W - ENQ_SRC_LSB - PORT_W) {1'b0}},
    source,
    {(ENQ_SRC_LSB - ENQ_HANDLE_LSB - SERIAL_W) {1'b0}},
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

  cvy_rel u_dut (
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
  wire [CLOCK_W-1:0] due_now = stamp_ns + delay_ns[delay_class*DELAY_W+:CLOCK_W];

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

`ifdef FORMAL
      always @(*) begin
        if (rst_n) begin
`ifndef FV_LOST
          p_once : assert (!leaving[slot] || (seen[slot] && to_port[slot] && !delivered[slot]));
          p_not_early :
          assert (!(leaving[slot] && held[slot] && !stepped[slot]) || !past_due[slot][CLOCK_W-1]);
`endif
`ifdef FV_LOST
          p_not_lost : assert (waited[slot] < LOST_LIMIT);
`endif
        end
      end
`endif
    end
  endgenerate

  // of two held entries of one source and class, the later never leaves
  // first at an egress that both go to
  wire same_fifo = held[0] && held[1] && fifo[0] == fifo[1] && to_port[0] && to_port[1];

`ifdef FORMAL
  always @(*) begin
    assume (first < second);
    assume (port_pick < 3);
    // time steps are rare, one within the bound, and none for the release
    // bound, which would otherwise not close within its time limit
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
    end
  end

`ifndef FV_LOST
  always @(*) begin
    if (rst_n) begin
      p_in_order : assert (!(leaving[1] && same_fifo) || delivered[0]);
    end
  end
`endif
`else
  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_once_0 :
  assert property (leaving[0] |-> seen[0] && to_port[0] && !delivered[0]);
  a_once_1 :
  assert property (leaving[1] |-> seen[1] && to_port[1] && !delivered[1]);
  a_not_early_0 :
  assert property (leaving[0] && held[0] && !stepped[0] |-> !past_due[0][CLOCK_W-1]);
  a_not_early_1 :
  assert property (leaving[1] && held[1] && !stepped[1] |-> !past_due[1][CLOCK_W-1]);
  a_not_lost_0 :
  assert property (waited[0] < LOST_LIMIT);
  a_not_lost_1 :
  assert property (waited[1] < LOST_LIMIT);
  a_in_order :
  assert property (leaving[1] && same_fifo |-> delivered[0]);
`endif

endmodule
