module cvy_mac_aes_chk (
    clk,
    rst_n,
    in_valid,
    in_tag,
    out_valid,
    out_tag
);

  parameter TAG_W = 8;

  localparam LATENCY = 20;

  input logic clk;
  input logic rst_n;
  input logic in_valid;
  input logic [TAG_W-1:0] in_tag;
  input logic out_valid;
  input logic [TAG_W-1:0] out_tag;

  // issue history, entry LATENCY-1 is due at the output now
  logic [LATENCY-1:0] issued;
  logic [  TAG_W-1:0] issued_tag[LATENCY];
  logic               due;
  logic [  TAG_W-1:0] due_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued <= '0;
    end else begin
      issued <= {issued[LATENCY-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    issued_tag[0] <= in_tag;
    for (int stage = 1; stage < LATENCY; stage++) begin
      issued_tag[stage] <= issued_tag[stage-1];
    end
  end

  assign due = issued[LATENCY-1];
  assign due_tag = issued_tag[LATENCY-1];

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // valid bits known
  a_in_valid_known :
  assert property (!$isunknown(in_valid))
  else $error("in_valid unknown");

  a_out_valid_known :
  assert property (!$isunknown(out_valid))
  else $error("out_valid unknown");

  // latency and tag
  a_latency :
  assert property (out_valid == due)
  else $error("out_valid %0b, in_valid %0b 20 cycles earlier", $sampled(out_valid), $sampled(due));

  a_tag_carried :
  assert property (out_valid |-> out_tag == due_tag)
  else $error("out_tag %0h, issued with tag %0h", $sampled(out_tag), $sampled(due_tag));

endmodule

bind cvy_mac_aes cvy_mac_aes_chk #(.TAG_W(TAG_W)) u_cvy_mac_aes_chk (.*);
