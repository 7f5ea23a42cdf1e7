module cvy_csr_bank (
    clk,
    rst_n,
    init_done,
    snap,
    swap,
    snap_busy,
    inc_count,
    inc_bytes,
    rd_valid,
    rd_word,
    rd_half,
    rd_data
);

  `include "cvy_defs.vh"
  `include "cvy_regs.vh"

  parameter NUM_WORD = 75;
  parameter NUM_BYTE_WORD = 40;
  parameter WORD_W = 7;
  parameter INC_W = 5;
  parameter FRAME_LEN_W = 16;
  parameter PEND_W = 13;
  parameter PEND_BYTES_W = 17;

  localparam NUM_SLOT = 2 * NUM_WORD;
  localparam SLOT_W = WORD_W + 1;
  localparam [SLOT_W-1:0] LAST_SLOT = NUM_SLOT - 1;
  localparam [SLOT_W-1:0] FIRST_BANK1 = NUM_WORD;
  localparam DATA_W = 2 * COUNTER_W;
  localparam [1:0] SNAP_IDLE = 2'd0;
  localparam [1:0] SNAP_WAIT = 2'd1;
  localparam [1:0] SNAP_SETTLE = 2'd2;
  localparam [1:0] SNAP_DRAIN = 2'd3;

  input wire clk;
  input wire rst_n;
  output wire init_done;
  input wire snap;
  input wire swap;
  output wire snap_busy;
  input wire [NUM_WORD*INC_W-1:0] inc_count;
  input wire [NUM_BYTE_WORD*FRAME_LEN_W-1:0] inc_bytes;
  input wire rd_valid;
  input wire [WORD_W-1:0] rd_word;
  input wire rd_half;
  output wire [COUNTER_W-1:0] rd_data;

  reg live_bank;
  wire count_bank;
  reg [1:0] snap_state;

  // pending counts per word and bank
  reg [PEND_W-1:0] pend_count[0:NUM_SLOT-1];
  reg [PEND_BYTES_W-1:0] pend_bytes[0:NUM_SLOT-1];
  reg [NUM_SLOT-1:0] pending_q;
  reg [SLOT_W-1:0] scan_slot;
  reg [NUM_SLOT-1:0] scan_onehot;
  wire scan_pending;
  wire scan_bank;
  wire [SLOT_W-1:0] scan_offset;
  wire unused_scan_bit;
  wire scan_take;
  reg shadow_pending_q;
  wire [NUM_WORD-1:0] pending_bank0;
  wire [NUM_WORD-1:0] pending_bank1;

  reg [1:0] queue_valid;
  reg queue_bank[0:1];
  reg [WORD_W-1:0] queue_word[0:1];
  reg [PEND_W-1:0] queue_count[0:1];
  reg [PEND_BYTES_W-1:0] queue_bytes[0:1];
  wire queue_old;
  wire pop;
  reg skid_valid;
  reg skid_bank;
  reg [WORD_W-1:0] skid_word;
  reg [PEND_W-1:0] skid_count;
  reg [PEND_BYTES_W-1:0] skid_bytes;

  wire valid_s1;
  wire bank_s1;
  wire [WORD_W-1:0] word_s1;
  wire [PEND_BYTES_W+PEND_W-1:0] add_s1;

  wire unused_read_s2;
  reg half_s2;
  wire [DATA_W-1:0] current_s2;

  // Events of the swap cycle already count in the new bank, because the
  // swap pulse comes with the first outcome of the new bank.
  assign count_bank = live_bank ^ swap;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_bank <= 1'b0;
    end else begin
      live_bank <= count_bank;
    end
  end

  // snapshot: wait for the swap, then for the old bank to drain
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_state <= SNAP_IDLE;
    end else begin
      case (snap_state)
        SNAP_IDLE: begin
          if (snap) begin
            snap_state <= SNAP_WAIT;
          end
        end
        SNAP_WAIT: begin
          if (swap) begin
            snap_state <= SNAP_SETTLE;
          end
        end
        SNAP_SETTLE: snap_state <= SNAP_DRAIN;
        default: begin
          if (!shadow_pending_q && !queue_old) begin
            snap_state <= SNAP_IDLE;
          end
        end
      endcase
    end
  end

  assign snap_busy = (snap_state != SNAP_IDLE);

  // Pending counts, taken by the scan one word per cycle into a two-entry
  // queue. Neither the take nor the pop depends on the register read of the
  // setup phase: a word popped in the cycle of a read waits one cycle in
  // the skid register.
  assign pop = queue_valid[0] && !skid_valid && init_done;
  assign scan_take = scan_pending && !queue_valid[1];
  assign scan_pending = |(pending_q & scan_onehot);

  genvar slot;
  generate
    for (slot = 0; slot < NUM_SLOT; slot = slot + 1) begin : g_slot
      localparam WORD = slot % NUM_WORD;
      localparam [0:0] BANK = (slot >= NUM_WORD) ? 1'b1 : 1'b0;
      wire take;
      wire [INC_W-1:0] word_count;
      wire [FRAME_LEN_W-1:0] word_bytes;
      wire [INC_W-1:0] add_count;
      wire [FRAME_LEN_W-1:0] add_bytes;
      wire [PEND_W-1:0] sum_count;
      wire [PEND_BYTES_W-1:0] sum_bytes;
      wire added;

      assign take = scan_take && scan_onehot[slot];
      assign word_count = inc_count[WORD*INC_W+:INC_W];

      if (WORD < NUM_BYTE_WORD) begin : g_bytes
        assign word_bytes = inc_bytes[WORD*FRAME_LEN_W+:FRAME_LEN_W];
      end else begin : g_no_bytes
        assign word_bytes = {FRAME_LEN_W{1'b0}};
      end

      assign add_count = (count_bank == BANK) ? word_count : {INC_W{1'b0}};
      assign add_bytes = (count_bank == BANK) ? word_bytes : {FRAME_LEN_W{1'b0}};

      // The take and the bank only select between sums formed beforehand,
      // because the bank comes late from the snapshot swap.
      assign sum_count = (count_bank == BANK) ?
          pend_count[slot] + {{(PEND_W - INC_W) {1'b0}}, word_count} : pend_count[slot];
      assign sum_bytes = (count_bank == BANK) ?
          pend_bytes[slot] + {{(PEND_BYTES_W - FRAME_LEN_W) {1'b0}}, word_bytes} : pend_bytes[slot];
      assign added = (add_count != {INC_W{1'b0}}) || (add_bytes != {FRAME_LEN_W{1'b0}});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pend_count[slot] <= {PEND_W{1'b0}};
          pend_bytes[slot] <= {PEND_BYTES_W{1'b0}};
          pending_q[slot]  <= 1'b0;
        end else if (take) begin
          pend_count[slot] <= {{(PEND_W - INC_W) {1'b0}}, add_count};
          pend_bytes[slot] <= {{(PEND_BYTES_W - FRAME_LEN_W) {1'b0}}, add_bytes};
          pending_q[slot]  <= added;
        end else begin
          pend_count[slot] <= sum_count;
          pend_bytes[slot] <= sum_bytes;
          pending_q[slot]  <= pending_q[slot] || added;
        end
      end
    end
  endgenerate

  assign scan_bank = (scan_slot >= FIRST_BANK1);
  assign scan_offset = scan_bank ? scan_slot - FIRST_BANK1 : scan_slot;
  assign unused_scan_bit = scan_offset[SLOT_W-1];
  assign pending_bank0 = pending_q[NUM_WORD-1:0];
  assign pending_bank1 = pending_q[NUM_SLOT-1:NUM_WORD];
  assign queue_old = (queue_valid[0] && queue_bank[0] != live_bank) ||
      (queue_valid[1] && queue_bank[1] != live_bank) || (skid_valid && skid_bank != live_bank);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_slot <= {SLOT_W{1'b0}};
      scan_onehot <= {{(NUM_SLOT - 1) {1'b0}}, 1'b1};
      shadow_pending_q <= 1'b0;
    end else begin
      if (!scan_pending || scan_take) begin
        scan_slot   <= (scan_slot == LAST_SLOT) ? {SLOT_W{1'b0}} : scan_slot + 1'b1;
        scan_onehot <= {scan_onehot[NUM_SLOT-2:0], scan_onehot[NUM_SLOT-1]};
      end
      shadow_pending_q <= live_bank ? (|pending_bank0) : (|pending_bank1);
    end
  end

  // queue: the head feeds the pipeline, a take fills the first free entry
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid <= 2'b00;
    end else begin
      queue_valid[0] <= (queue_valid[0] && !pop) || queue_valid[1] || scan_take;
      queue_valid[1] <= queue_valid[1] ? !pop : (queue_valid[0] && !pop && scan_take);
    end
  end

  always @(posedge clk) begin
    if (!queue_valid[0] || pop) begin
      if (queue_valid[1]) begin
        queue_bank[0]  <= queue_bank[1];
        queue_word[0]  <= queue_word[1];
        queue_count[0] <= queue_count[1];
        queue_bytes[0] <= queue_bytes[1];
      end else begin
        queue_bank[0]  <= scan_bank;
        queue_word[0]  <= scan_offset[WORD_W-1:0];
        queue_count[0] <= pend_count[scan_slot];
        queue_bytes[0] <= pend_bytes[scan_slot];
      end
    end
    if (!queue_valid[1] || pop) begin
      queue_bank[1]  <= scan_bank;
      queue_word[1]  <= scan_offset[WORD_W-1:0];
      queue_count[1] <= pend_count[scan_slot];
      queue_bytes[1] <= pend_bytes[scan_slot];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_valid <= 1'b0;
    end else begin
      skid_valid <= (pop || skid_valid) && rd_valid;
    end
  end

  always @(posedge clk) begin
    if (pop) begin
      skid_bank  <= queue_bank[0];
      skid_word  <= queue_word[0];
      skid_count <= queue_count[0];
      skid_bytes <= queue_bytes[0];
    end
  end

  // Read stage. A register read comes in the setup phase of its transfer
  // and goes first, so its count is ready in the access cycle. A read
  // returns one half and clears it.
  assign valid_s1 = rd_valid || skid_valid || pop;
  assign bank_s1  = rd_valid ? !live_bank : (skid_valid ? skid_bank : queue_bank[0]);
  assign word_s1  = rd_valid ? rd_word : (skid_valid ? skid_word : queue_word[0]);
  assign add_s1   = skid_valid ? {skid_bytes, skid_count} : {queue_bytes[0], queue_count[0]};

  cvy_cnt_bank #(
      .DEPTH(NUM_WORD),
      .HALF_W(COUNTER_W),
      .LOW_ADD_W(PEND_W),
      .HIGH_ADD_W(PEND_BYTES_W)
  ) u_count_bank (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .valid_s1(valid_s1),
      .read_s1(rd_valid),
      .clear_s1({rd_half, !rd_half}),
      .bank_s1(bank_s1),
      .index_s1(word_s1),
      .add_s1(add_s1),
      .read_s2(unused_read_s2),
      .current_s2(current_s2)
  );

  always @(posedge clk) begin
    half_s2 <= rd_half;
  end

  assign rd_data = half_s2 ? current_s2[COUNTER_W+:COUNTER_W] : current_s2[0+:COUNTER_W];

endmodule
