module cvy_rel_chk (
    clk,
    rst_n,
    rel_init_done,
    sta_out_valid,
    sta_out_dest,
    sta_out_entry,
    rel_enq_valid,
    rel_enq_entry
);

  `include "cvy_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire rel_init_done;
  input wire sta_out_valid;
  input wire [NUM_PORT-1:0] sta_out_dest;
  input wire [ENQ_W-1:0] sta_out_entry;
  input wire [NUM_PORT-1:0] rel_enq_valid;
  input wire [NUM_PORT*ENQ_W-1:0] rel_enq_entry;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_init_stays :
  assert property (rel_init_done |=> rel_init_done);

  a_outcome_has_dest :
  assert property (sta_out_valid |-> sta_out_dest != {NUM_PORT{1'b0}})
  else $error("accepted outcome without a destination");

  // every outcome reaches exactly its destinations one cycle later
  a_fan_out :
  assert property (##1 rel_enq_valid == ($past(sta_out_valid) ? $past(sta_out_dest) : '0))
  else $error("enqueue valid %h after outcome to %h", $sampled(rel_enq_valid), $past(sta_out_dest));

  genvar port;
  generate
    for (port = 0; port < NUM_PORT; port = port + 1) begin : g_port
      a_entry :
      assert property (rel_enq_valid[port] |-> rel_enq_entry[port*ENQ_W+:ENQ_W] == $past(
          sta_out_entry
      ))
      else $error("egress %0d receives a changed entry", port);
    end
  endgenerate

endmodule

bind cvy_rel cvy_rel_chk u_cvy_rel_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rel_init_done(rel_init_done),
    .sta_out_valid(sta_out_valid),
    .sta_out_dest(sta_out_dest),
    .sta_out_entry(sta_out_entry),
    .rel_enq_valid(rel_enq_valid),
    .rel_enq_entry(rel_enq_entry)
);
