module cvy_buf_fifo_chk (
    clk,
    rst_n,
    push,
    issue,
    ram_count,
    pushed,
    rd_pending,
    kept_full,
    out_valid,
    out_data,
    pop
);

  parameter DEPTH = 4096;
  parameter WIDTH = 12;

  localparam COUNT_W = $clog2(DEPTH) + 1;

  input logic clk;
  input logic rst_n;
  input logic push;
  input logic issue;
  input logic [COUNT_W-1:0] ram_count;
  input logic pushed;
  input logic rd_pending;
  input logic [2:0] kept_full;
  input logic out_valid;
  input logic [WIDTH-1:0] out_data;
  input logic pop;

  // words written and not yet read, kept here from push and issue alone
  logic [COUNT_W:0] stored;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored <= '0;
    end else begin
      stored <= stored + push - issue;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_no_overflow :
  assert property (push && !issue |-> stored < DEPTH)
  else $error("queue of %0d entries overflowed", DEPTH);

  a_no_underflow :
  assert property (issue |-> stored != 0)
  else $error("read issued from an empty queue");

  a_count_lag :
  assert property ({1'b0, ram_count} == stored - pushed + rd_pending)
  else $error("queue count %0d, expected %0d", ram_count, stored - pushed + rd_pending);

  a_count_range :
  assert property (ram_count <= DEPTH)
  else $error("queue count %0d above %0d", ram_count, DEPTH);

  a_slot_free :
  assert property (rd_pending |-> !kept_full[2])
  else $error("prefetched word found no slot");

  a_slots_in_order :
  assert property (kept_full inside {3'b000, 3'b001, 3'b011, 3'b111})
  else $error("output slots out of order");

  a_head_hold :
  assert property (out_valid && !pop |=> out_valid && $stable(out_data))
  else $error("queue head changed while waiting");

endmodule

bind cvy_buf_fifo cvy_buf_fifo_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_cvy_buf_fifo_chk (.*);
