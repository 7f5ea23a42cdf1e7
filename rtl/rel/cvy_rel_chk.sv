module cvy_rel_chk (
    clk,
    rst_n,
    rel_init_done,
    time_ns,
    epoch,
    cfg_delay_ns,
    sta_out_valid,
    sta_out_dest,
    sta_out_delayed,
    sta_out_delay_class,
    sta_out_stamp,
    sta_out_epoch,
    move_valid,
    move_dest
);

  `include "cvy_defs.vh"

  localparam DUE_W = 18;
  localparam DELAY_W = 32;
  localparam NUM_GROUP = 4;
  localparam LEAD_NS = 150;

  input wire clk;
  input wire rst_n;
  input wire rel_init_done;
  input wire [DUE_W-1:0] time_ns;
  input wire [EPOCH_W-1:0] epoch;
  input wire [DELAY_CLASSES*DELAY_W-1:0] cfg_delay_ns;
  input wire sta_out_valid;
  input wire [NUM_PORT-1:0] sta_out_dest;
  input wire sta_out_delayed;
  input wire [DELAY_CLASS_W-1:0] sta_out_delay_class;
  input wire [DUE_W-1:0] sta_out_stamp;
  input wire [EPOCH_W-1:0] sta_out_epoch;
  input wire [NUM_GROUP-1:0] move_valid;
  input wire [NUM_GROUP*NUM_PORT-1:0] move_dest;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_init_stays :
  assert property (rel_init_done |=> rel_init_done);

  a_outcome_has_dest :
  assert property (sta_out_valid |-> sta_out_dest != '0)
  else $error("accepted outcome without a destination");

  // the release order holds only for decisions that come with the lead
  wire [DUE_W-1:0] due = sta_out_stamp[DUE_W-1:0] +
      cfg_delay_ns[sta_out_delay_class*DELAY_W+:DUE_W];
  wire [DUE_W-1:0] lead = due - time_ns;
  wire held = sta_out_valid && sta_out_delayed && sta_out_epoch == epoch;

  a_lead :
  assert property (held |-> !lead[DUE_W-1] && lead >= LEAD_NS)
  else $error("delayed outcome arrives %0d ns before its due time", $signed(lead));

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
    .sta_out_delayed(sta_out_delayed),
    .sta_out_delay_class(sta_out_delay_class),
    .sta_out_stamp(sta_out_stamp[17:0]),
    .sta_out_epoch(sta_out_stamp[65:64]),
    .move_valid(move_valid),
    .move_dest(move_dest)
);
