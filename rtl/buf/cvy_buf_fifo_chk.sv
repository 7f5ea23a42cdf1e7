module cvy_buf_fifo_chk (
    clk,
    rst_n,
    push,
    pop,
    hold_valid,
    write_now,
    write_single,
    issue,
    rd_pending,
    rd_single,
    wr_count,
    rd_count,
    slot_count,
    out_valid,
    out_data
);

  parameter DEPTH = 4096;
  parameter WIDTH = 12;

  localparam WORDS = DEPTH / 2;
  localparam COUNT_W = $clog2(WORDS) + 1;
  localparam SLOTS = 8;

  input logic clk;
  input logic rst_n;
  input logic push;
  input logic pop;
  input logic hold_valid;
  input logic write_now;
  input logic write_single;
  input logic issue;
  input logic rd_pending;
  input logic rd_single;
  input logic [COUNT_W-1:0] wr_count;
  input logic [COUNT_W-1:0] rd_count;
  input logic [3:0] slot_count;
  input logic out_valid;
  input logic [WIDTH-1:0] out_data;

  // entries and words kept here from the strobes alone
  logic [$clog2(DEPTH)+1:0] entries;
  logic [COUNT_W:0] words;
  logic [COUNT_W:0] singles;
  logic [COUNT_W-1:0] ram_words;
  int parts;
  int landing;

  assign ram_words = wr_count - rd_count;

  assign landing = rd_pending ? (rd_single ? 1 : 2) : 0;
  assign parts = 2 * int'(words) - (int'(singles) - int'(rd_pending && rd_single)) + int'(hold_valid) +
      int'(slot_count) + landing;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entries <= '0;
      words   <= '0;
      singles <= '0;
    end else begin
      entries <= entries + push - (pop && out_valid);
      words   <= words + write_now - issue;
      singles <= singles + write_single - (rd_pending && rd_single);
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_no_overflow :
  assert property (push && !(pop && out_valid) |-> entries < DEPTH)
  else $error("queue of %0d entries overflowed", DEPTH);

  a_words_fit :
  assert property (words <= WORDS)
  else $error("queue RAM holds %0d words, more than %0d", words, WORDS);

  a_word_count :
  assert property ({1'b0, ram_words} == words)
  else $error("queue word count %0d, expected %0d", ram_words, words);

  a_no_underflow :
  assert property (issue |-> ram_words != 0)
  else $error("read issued from an empty queue RAM");

  a_one_port :
  assert property (!(issue && write_now))
  else $error("read and write in one cycle of a one-port RAM");

  // the capacity rests on one single-entry word at most in the RAM
  a_one_single :
  assert property (singles - (rd_pending && rd_single) <= 1)
  else $error("%0d single-entry words in the queue RAM", singles - (rd_pending && rd_single));

  a_slot_room :
  assert property (slot_count <= SLOTS)
  else $error("output slots hold %0d entries", slot_count);

  a_entry_count :
  assert property (int'(entries) == parts)
  else $error("queue holds %0d entries, its parts %0d", entries, parts);

  a_head_hold :
  assert property (out_valid && !pop |=> out_valid && $stable(out_data))
  else $error("queue head changed while waiting");

endmodule

bind cvy_buf_fifo cvy_buf_fifo_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_cvy_buf_fifo_chk (.*);
