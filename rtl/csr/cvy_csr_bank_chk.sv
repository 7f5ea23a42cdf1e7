module cvy_csr_bank_chk (
    clk,
    rst_n,
    init_done,
    swap,
    rd_valid,
    snap_busy,
    count_bank,
    inc_count,
    inc_bytes,
    scan_take,
    scan_slot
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

  input wire clk;
  input wire rst_n;
  input wire init_done;
  input wire swap;
  input wire rd_valid;
  input wire snap_busy;
  input wire count_bank;
  input wire [NUM_WORD*INC_W-1:0] inc_count;
  input wire [NUM_BYTE_WORD*FRAME_LEN_W-1:0] inc_bytes;
  input wire scan_take;
  input wire [SLOT_W-1:0] scan_slot;

  // Pending counts kept without truncation. Neither may reach the width of
  // its register, or counts would be lost while a word waits for the scan.
  longint unsigned wide_count [NUM_SLOT];
  longint unsigned wide_bytes [NUM_SLOT];
  longint unsigned most_count;
  longint unsigned most_bytes;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < NUM_SLOT; slot++) begin
        wide_count[slot] <= 0;
        wide_bytes[slot] <= 0;
      end
    end else begin
      for (int slot = 0; slot < NUM_SLOT; slot++) begin
        automatic int word = slot % NUM_WORD;
        automatic bit mine = (slot >= NUM_WORD) == count_bank;
        automatic bit taken = scan_take && scan_slot == SLOT_W'(slot);
        wide_count[slot] <= (taken ? 0 : wide_count[slot]) +
            (mine ? 64'(inc_count[word*INC_W+:INC_W]) : 64'd0);
        if (word < NUM_BYTE_WORD) begin
          wide_bytes[slot] <= (taken ? 0 : wide_bytes[slot]) +
              (mine ? 64'(inc_bytes[word*FRAME_LEN_W+:FRAME_LEN_W]) : 64'd0);
        end
      end
    end
  end

  always @* begin
    most_count = 0;
    most_bytes = 0;
    for (int slot = 0; slot < NUM_SLOT; slot++) begin
      if (wide_count[slot] > most_count) most_count = wide_count[slot];
      if (wide_bytes[slot] > most_bytes) most_bytes = wide_bytes[slot];
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_pending_fits :
  assert property (most_count < (64'd1 << PEND_W) && most_bytes < (64'd1 << PEND_BYTES_W))
  else
    $error("pending count %0d or bytes %0d overflow", $sampled(most_count), $sampled(most_bytes));

  // a read of the shadow bank never meets a swap or an undrained old bank
  a_read_settled :
  assert property (rd_valid |-> init_done && !snap_busy && !swap);

endmodule

bind cvy_csr_bank cvy_csr_bank_chk #(
    .NUM_WORD(NUM_WORD),
    .NUM_BYTE_WORD(NUM_BYTE_WORD),
    .WORD_W(WORD_W),
    .INC_W(INC_W),
    .FRAME_LEN_W(FRAME_LEN_W),
    .PEND_W(PEND_W),
    .PEND_BYTES_W(PEND_BYTES_W)
) u_cvy_csr_bank_chk (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .swap(swap),
    .rd_valid(rd_valid),
    .snap_busy(snap_busy),
    .count_bank(count_bank),
    .inc_count(inc_count),
    .inc_bytes(inc_bytes),
    .scan_take(scan_take),
    .scan_slot(scan_slot)
);
