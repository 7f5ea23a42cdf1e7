module cvy_rel (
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
    rel_enq_valid,
    rel_enq_entry
);

  `include "cvy_defs.vh"

  parameter GROUP_ENTRIES = 1024;
  parameter RELEASE_DEPTH = 64;
  parameter HOLD_DEPTH = 256;

  localparam NUM_DELAY_CLASS = 8;
  localparam DELAY_W = 32;
  localparam NUM_GROUP = 4;
  localparam GROUP_W = 2;
  localparam FIFO_W = 6;
  localparam DUE_W = 18;
  localparam DUE_TAG_W = DUE_W + EPOCH_W;
  localparam STEP_W = 3;
  localparam STEPS = 1 << STEP_W;
  localparam RKEY_W = 11;
  localparam HOLD_COUNT_W = $clog2(HOLD_DEPTH) + 1;
  localparam [HOLD_COUNT_W-1:0] HOLD_FULL = HOLD_DEPTH - 2;

  input wire clk;
  input wire rst_n;
  output reg rel_init_done;
  input wire [TIME_W-1:0] time_ns;
  input wire [EPOCH_W-1:0] epoch;
  input wire [NUM_DELAY_CLASS*DELAY_W-1:0] cfg_delay_ns;
  input wire sta_out_valid;
  input wire [NUM_PORT-1:0] sta_out_dest;
  input wire [ENQ_W-1:0] sta_out_entry;
  input wire sta_out_delayed;
  input wire [DELAY_CLASS_W-1:0] sta_out_delay_class;
  input wire [STAMP_W-1:0] sta_out_stamp;
  output reg [NUM_PORT-1:0] rel_enq_valid;
  output wire [NUM_PORT*ENQ_W-1:0] rel_enq_entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_init_done <= 1'b0;
    end else begin
      rel_init_done <= 1'b1;
    end
  end

  // Time stage. Keys are formed against now_ns, one cycle behind the port.
  // The step is the time that the port has moved on since, saturated at
  // seven, and zero after a jump. A full subtraction from the port does not
  // fit the cycle, so the step for every value of the four low bits is
  // registered from the time of the previous cycle, and the port only
  // selects it beside an equality compare of the other bits.
  localparam HIGH_W = DUE_W - 4;
  localparam LOW_VALUES = 16;

  reg [DUE_W-1:0] now_ns;
  reg [HIGH_W-1:0] now_high_next;
  reg [EPOCH_W-1:0] now_epoch;
  wire [LOW_VALUES*STEP_W-1:0] step_same;
  wire [LOW_VALUES*STEP_W-1:0] step_carry;
  wire same_high;
  wire next_high;
  wire [STEP_W-1:0] step_next;

  genvar low;

  generate
    for (low = 0; low < LOW_VALUES; low = low + 1) begin : g_low
      localparam [4:0] LOW_NS = low;
      localparam [STEP_W-1:0] RESET_STEP = LOW_NS[3] ? {STEP_W{1'b1}} : LOW_NS[STEP_W-1:0];
      wire [4:0] since;
      wire [STEP_W-1:0] since_step;
      reg [STEP_W-1:0] same_step;
      reg [STEP_W-1:0] carry_step;

      assign since = LOW_NS - {1'b0, time_ns[3:0]};
      assign since_step = since[3] ? {STEP_W{1'b1}} : since[STEP_W-1:0];

      // high bits unchanged, or one on after a carry out of the low bits
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          same_step  <= RESET_STEP;
          carry_step <= {STEP_W{1'b1}};
        end else begin
          same_step  <= since[4] ? {STEP_W{1'b0}} : since_step;
          carry_step <= since[4] ? since_step : {STEP_W{1'b1}};
        end
      end

      assign step_same[low*STEP_W+:STEP_W]  = same_step;
      assign step_carry[low*STEP_W+:STEP_W] = carry_step;
    end
  endgenerate

  // Both compares hold only in the reset state, where the low bits of
  // now_ns are zero and the table for unchanged high bits is the right one.
  assign same_high = (time_ns[DUE_W-1:4] == now_ns[DUE_W-1:4]);
  assign next_high = (time_ns[DUE_W-1:4] == now_high_next);
  assign step_next = same_high ? step_same[time_ns[3:0]*STEP_W+:STEP_W] :
      ({STEP_W{next_high}} & step_carry[time_ns[3:0]*STEP_W+:STEP_W]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_ns <= {DUE_W{1'b0}};
      now_high_next <= {HIGH_W{1'b0}};
      now_epoch <= {EPOCH_W{1'b0}};
    end else begin
      now_ns <= time_ns[DUE_W-1:0];
      now_high_next <= time_ns[DUE_W-1:4] + 1'b1;
      now_epoch <= epoch;
    end
  end

  // due times are compared modulo 2^18 ns, far beyond the longest delay
  wire unused_high_bits;
  wire [DELAY_W-1:0] delay_s0;
  wire [PORT_W-1:0] source_s0;

  assign delay_s0 = cfg_delay_ns[sta_out_delay_class*DELAY_W+:DELAY_W];
  assign source_s0 = sta_out_entry[ENQ_SRC_LSB+:PORT_W];
  assign unused_high_bits = ^{
    time_ns[TIME_W-1:DUE_W], sta_out_stamp[TIME_W-1:DUE_W], delay_s0[DELAY_W-1:DUE_W]
  };

  // arrival, first stage
  reg valid_s1;
  reg delayed_s1;
  reg source_ok_s1;
  reg [NUM_PORT-1:0] dest_s1;
  reg [ENQ_W-1:0] entry_s1;
  reg [GROUP_W-1:0] group_s1;
  reg [FIFO_W-1:0] fifo_s1;
  reg [DUE_W-1:0] stamp_s1;
  reg [EPOCH_W-1:0] stamp_epoch_s1;
  reg [DUE_W-1:0] delay_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      delayed_s1 <= 1'b0;
      source_ok_s1 <= 1'b0;
      dest_s1 <= {NUM_PORT{1'b0}};
      entry_s1 <= {ENQ_W{1'b0}};
      group_s1 <= {GROUP_W{1'b0}};
      fifo_s1 <= {FIFO_W{1'b0}};
      stamp_s1 <= {DUE_W{1'b0}};
      stamp_epoch_s1 <= {EPOCH_W{1'b0}};
      delay_s1 <= {DUE_W{1'b0}};
    end else begin
      valid_s1 <= sta_out_valid;
      if (sta_out_valid) begin
        delayed_s1 <= sta_out_delayed;
        source_ok_s1 <= (source_s0 < NUM_PORT);
        dest_s1 <= sta_out_dest;
        entry_s1 <= sta_out_entry;
        group_s1 <= source_s0[GROUP_W-1:0];
        fifo_s1 <= {source_s0[PORT_W-1:GROUP_W], sta_out_delay_class};
        stamp_s1 <= sta_out_stamp[STAMP_NS_LSB+:DUE_W];
        stamp_epoch_s1 <= sta_out_stamp[STAMP_EPOCH_LSB+:EPOCH_W];
        delay_s1 <= delay_s0[DUE_W-1:0];
      end
    end
  end

  // arrival, second stage: due time, then a free entry or release at once
  reg valid_s2;
  // held entries one-hot by source group
  reg [NUM_GROUP-1:0] hold_s2;
  reg [NUM_PORT-1:0] dest_s2;
  reg [ENQ_W-1:0] entry_s2;
  reg [FIFO_W-1:0] fifo_s2;
  reg [DUE_TAG_W-1:0] tag_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      hold_s2  <= {NUM_GROUP{1'b0}};
      dest_s2  <= {NUM_PORT{1'b0}};
      entry_s2 <= {ENQ_W{1'b0}};
      fifo_s2  <= {FIFO_W{1'b0}};
      tag_s2   <= {DUE_TAG_W{1'b0}};
    end else begin
      valid_s2 <= valid_s1;
      hold_s2  <= {NUM_GROUP{valid_s1 && delayed_s1 && source_ok_s1 && (stamp_epoch_s1 == now_epoch)}} &
          ({{(NUM_GROUP - 1) {1'b0}}, 1'b1} << group_s1);
      if (valid_s1) begin
        dest_s2  <= dest_s1;
        entry_s2 <= entry_s1;
        fifo_s2  <= fifo_s1;
        tag_s2   <= {stamp_epoch_s1, stamp_s1 + delay_s1};
      end
    end
  end

  // source groups
  wire [NUM_GROUP-1:0] free_valid;
  wire [NUM_GROUP-1:0] store;
  wire [NUM_GROUP-1:0] move_valid;
  wire [NUM_GROUP*DUE_TAG_W-1:0] move_tag;
  wire [NUM_GROUP*NUM_PORT-1:0] move_dest;
  wire [NUM_GROUP*ENQ_W-1:0] move_entry;
  reg [NUM_GROUP-1:0] move_ready;
  wire [NUM_GROUP*NUM_PORT-1:0] crowded;
  wire store_s2;
  wire imm_valid;

  assign store_s2  = (store != {NUM_GROUP{1'b0}});
  assign imm_valid = valid_s2 && !store_s2;

  genvar group;

  generate
    for (group = 0; group < NUM_GROUP; group = group + 1) begin : g_group
      assign store[group] = valid_s2 && hold_s2[group] && free_valid[group];

      cvy_rel_group #(
          .NUM_ENTRY(GROUP_ENTRIES)
      ) u_group (
          .clk(clk),
          .rst_n(rst_n),
          .now_ns(now_ns),
          .now_epoch(now_epoch),
          .free_valid(free_valid[group]),
          .arrival_fifo(fifo_s1),
          .store(store[group]),
          .store_fifo(fifo_s2),
          .store_tag(tag_s2),
          .store_dest(dest_s2),
          .store_entry(entry_s2),
          .move_ready(move_ready[group]),
          .move_valid(move_valid[group]),
          .move_tag(move_tag[group*DUE_TAG_W+:DUE_TAG_W]),
          .move_dest(move_dest[group*NUM_PORT+:NUM_PORT]),
          .move_entry(move_entry[group*ENQ_W+:ENQ_W])
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          move_ready[group] <= 1'b0;
        end else begin
          move_ready[group] <= (crowded[group*NUM_PORT+:NUM_PORT] == {NUM_PORT{1'b0}});
        end
      end
    end
  endgenerate

  // Per egress: the offer with the smallest key when it is due, else
  // waiting immediate outcomes, else a new one. Offer keys are formed against
  // the time of two cycles back, and the registered step brings them to the
  // time of the previous cycle. Every key has the same reference, so the
  // first offer is chosen from registers, and it is due when its rest does
  // not exceed the step that the port shows now. A head thus leaves at the
  // edge whose time reaches its due time.
  genvar port;
  genvar queue;
  genvar other;
  genvar step;

  generate
    for (port = 0; port < NUM_PORT; port = port + 1) begin : g_port
      wire [2*NUM_GROUP-1:0] offer_select;
      wire [2*NUM_GROUP-1:0] offer_valid;
      wire [2*NUM_GROUP-1:0] offer_near;
      wire [2*NUM_GROUP*RKEY_W-1:0] offer_key;
      wire [NUM_GROUP*ENQ_W-1:0] offer_entry;
      wire [NUM_GROUP-1:0] valid;
      wire [NUM_GROUP-1:0] near;
      wire [NUM_GROUP-1:0] close;
      wire [NUM_GROUP-1:0] first;
      wire [NUM_GROUP-1:0] late;
      wire [NUM_GROUP*STEP_W-1:0] rest_low;
      wire [STEPS*NUM_GROUP-1:0] due_by;
      wire [STEPS-1:0] due_at;
      reg [ENQ_W-1:0] release_entry;
      wire release_turn;
      wire release_now;
      wire hold_head_valid;
      wire [ENQ_W-1:0] hold_head;
      wire [HOLD_COUNT_W-1:0] hold_count;
      wire hold_push;
      wire hold_pop;
      wire direct;
      reg hold_full;
      reg [ENQ_W-1:0] enq_entry;
      integer pick;

      // a copy of the step per egress, because the step reaches every key
      reg [STEP_W-1:0] port_step;
      wire [STEP_W:0] reach;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          port_step <= {STEP_W{1'b0}};
        end else begin
          port_step <= step_next;
        end
      end

      // largest key that can be due in this cycle
      assign reach = {1'b0, port_step} + {1'b0, {STEP_W{1'b1}}};

      for (queue = 0; queue < NUM_GROUP; queue = queue + 1) begin : g_queue
        wire [1:0] select;
        wire [1:0] close_of;
        wire [1:0] late_of;
        wire [2*STEP_W-1:0] rest_of;
        wire [NUM_GROUP-1:0] ahead;
        genvar offer;

        cvy_rel_queue #(
            .DEPTH(RELEASE_DEPTH),
            .LIMIT(RELEASE_DEPTH - 8)
        ) u_queue (
            .clk(clk),
            .rst_n(rst_n),
            .now_ns(now_ns),
            .now_epoch(now_epoch),
            .push(move_valid[queue] && move_dest[queue*NUM_PORT+port]),
            .push_tag(move_tag[queue*DUE_TAG_W+:DUE_TAG_W]),
            .push_entry(move_entry[queue*ENQ_W+:ENQ_W]),
            .take(first[queue] && release_now),
            .offer_select(offer_select[2*queue+:2]),
            .offer_valid(offer_valid[2*queue+:2]),
            .offer_near(offer_near[2*queue+:2]),
            .offer_key(offer_key[2*queue*RKEY_W+:2*RKEY_W]),
            .offer_entry(offer_entry[queue*ENQ_W+:ENQ_W]),
            .crowded(crowded[queue*NUM_PORT+port])
        );

        // Each queue has two offers, of which the select names one. Every
        // figure is formed for both and selected last.
        assign select = offer_select[2*queue+:2];
        assign valid[queue] = |(select & offer_valid[2*queue+:2]);
        assign near[queue] = |(select & offer_valid[2*queue+:2] & offer_near[2*queue+:2]);
        assign close[queue] = |(select & close_of);
        assign late[queue] = |(select & late_of);
        assign rest_low[queue*STEP_W+:STEP_W] =
            ({STEP_W{select[0]}} & rest_of[0+:STEP_W]) | ({STEP_W{select[1]}} & rest_of[STEP_W+:STEP_W]);

        // Close keys lie within the reach, so that only the three low bits of
        // their rest to the previous cycle's time can be nonzero.
        for (offer = 0; offer < 2; offer = offer + 1) begin : g_offer
          wire [RKEY_W-1:0] key = offer_key[(2*queue+offer)*RKEY_W+:RKEY_W];

          assign close_of[offer] = key[RKEY_W-1] ||
              (key[RKEY_W-2:STEP_W+1] == {(RKEY_W - STEP_W - 2) {1'b0}} && key[STEP_W:0] <= reach);
          assign late_of[offer] = ($signed(key) < $signed({{(RKEY_W - STEP_W) {1'b0}}, port_step}));
          assign rest_of[offer*STEP_W+:STEP_W] = key[STEP_W-1:0] - port_step;
        end

        // the order of each pair of offers, ties to the lower group
        for (other = 0; other < NUM_GROUP; other = other + 1) begin : g_other
          if (other == queue) begin : g_self
            assign ahead[other] = 1'b0;
          end else begin : g_pair
            wire [3:0] pair_ahead;
            wire [3:0] pair_select;
            genvar mine;
            genvar theirs;

            for (mine = 0; mine < 2; mine = mine + 1) begin : g_mine
              for (theirs = 0; theirs < 2; theirs = theirs + 1) begin : g_theirs
                wire [RKEY_W-1:0] my_key = offer_key[(2*queue+mine)*RKEY_W+:RKEY_W];
                wire [RKEY_W-1:0] their_key = offer_key[(2*other+theirs)*RKEY_W+:RKEY_W];

                assign pair_select[2*mine+theirs] = select[mine] && offer_select[2*other+theirs];
                if (other < queue) begin : g_lower
                  assign pair_ahead[2*mine+theirs] = offer_valid[2*other+theirs] && ($signed(
                      their_key
                  ) <= $signed(
                      my_key
                  ));
                end else begin : g_higher
                  assign pair_ahead[2*mine+theirs] = offer_valid[2*other+theirs] && ($signed(
                      their_key
                  ) < $signed(
                      my_key
                  ));
                end
              end
            end

            assign ahead[other] = |(pair_select & pair_ahead);
          end
        end

        assign first[queue] = valid[queue] && (ahead == {NUM_GROUP{1'b0}});

        for (step = 0; step < STEPS - 1; step = step + 1) begin : g_due
          localparam [STEP_W-1:0] STEP_NS = step;
          assign due_by[step*NUM_GROUP+queue] = valid[queue] &&
              (late[queue] || (close[queue] && rest_low[queue*STEP_W+:STEP_W] <= STEP_NS));
        end

        assign due_by[(STEPS-1)*NUM_GROUP+queue] = valid[queue] && (late[queue] || close[queue]);
      end

      always @(*) begin
        release_entry = {ENQ_W{1'b0}};
        for (pick = 0; pick < NUM_GROUP; pick = pick + 1) begin
          if (first[pick]) begin
            release_entry = offer_entry[pick*ENQ_W+:ENQ_W];
          end
        end
      end

      // The turn goes to the release fifos while an offer is near, that is
      // while it can fall due with the largest step. An offer is due when
      // it is late or close and its rest is within the step, and whenever
      // one is due, so is the first. The decision is prepared for every
      // step, and the step from the port only selects it.
      assign release_turn = (near != {NUM_GROUP{1'b0}}) && !hold_full;

      for (step = 0; step < STEPS; step = step + 1) begin : g_turn
        assign due_at[step] = release_turn && (due_by[step*NUM_GROUP+:NUM_GROUP] != {NUM_GROUP{1'b0}});
      end

      assign release_now = due_at[step_next];

      cvy_rel_fifo #(
          .DEPTH(HOLD_DEPTH),
          .WIDTH(ENQ_W)
      ) u_hold (
          .clk(clk),
          .rst_n(rst_n),
          .push(hold_push),
          .push_data(entry_s2),
          .pop(hold_pop),
          .head_valid(hold_head_valid),
          .head_data(hold_head),
          .count(hold_count)
      );

      // A nearly full hold fifo takes the egress ahead of due held entries,
      // so it cannot overflow. The flag is registered, so it rises two words
      // short of full.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hold_full <= 1'b0;
        end else begin
          hold_full <= (hold_count >= HOLD_FULL);
        end
      end

      // Immediate outcomes give way to every offer that is near, so that the
      // hold fifo is decided without the port. The egress can then stay idle
      // for a few cycles before a due time.
      assign hold_push = imm_valid && dest_s2[port] && (release_turn || hold_count != {HOLD_COUNT_W{1'b0}});
      assign hold_pop = hold_head_valid && !release_turn;
      assign direct = imm_valid && dest_s2[port] && !release_turn && (hold_count == {HOLD_COUNT_W{1'b0}});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rel_enq_valid[port] <= 1'b0;
          enq_entry <= {ENQ_W{1'b0}};
        end else begin
          rel_enq_valid[port] <= release_now || hold_pop || direct;
          if (release_turn) begin
            enq_entry <= release_entry;
          end else if (hold_pop) begin
            enq_entry <= hold_head;
          end else if (direct) begin
            enq_entry <= entry_s2;
          end
        end
      end

      assign rel_enq_entry[port*ENQ_W+:ENQ_W] = enq_entry;
    end
  endgenerate

endmodule
