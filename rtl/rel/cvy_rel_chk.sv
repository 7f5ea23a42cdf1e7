module cvy_rel_chk (
    clk,
    rst_n,
    rel_init_done,
    now_ns,
    epoch,
    sta_out_valid,
    sta_out_dest,
    move_valid,
    move_dest,
    move_due,
    move_epoch
);

  `include "cvy_defs.vh"

  localparam DUE_W = 18;

  input wire clk;
  input wire rst_n;
  input wire rel_init_done;
  input wire [DUE_W-1:0] now_ns;
  input wire [EPOCH_W-1:0] epoch;
  input wire sta_out_valid;
  input wire [NUM_PORT-1:0] sta_out_dest;
  input wire move_valid;
  input wire [NUM_PORT-1:0] move_dest;
  input wire [DUE_W-1:0] move_due;
  input wire [EPOCH_W-1:0] move_epoch;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_init_stays :
  assert property (rel_init_done |=> rel_init_done);

  a_outcome_has_dest :
  assert property (sta_out_valid |-> sta_out_dest != {NUM_PORT{1'b0}})
  else $error("accepted outcome without a destination");

  a_move_has_dest :
  assert property (move_valid |-> move_dest != {NUM_PORT{1'b0}})
  else $error("moved entry without a destination");

  // moves that are not yet due reach each release fifo in due order, so a
  // head never blocks an earlier entry behind it
  wire [DUE_W-1:0] move_to_due = move_due - now_ns;
  wire move_early = move_valid && move_epoch == epoch && !move_to_due[DUE_W-1];

  genvar port;
  generate
    for (port = 0; port < NUM_PORT; port = port + 1) begin : g_port
      logic last_valid;
      logic [DUE_W-1:0] last_due;
      logic [EPOCH_W-1:0] last_epoch;
      wire [DUE_W-1:0] step = move_due - last_due;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          last_valid <= 1'b0;
        end else if (move_valid && move_dest[port]) begin
          last_valid <= 1'b1;
          last_due   <= move_due;
          last_epoch <= move_epoch;
        end
      end

      a_due_order :
      assert property (move_early && move_dest[port] && last_valid && last_epoch == move_epoch
          |-> !step[DUE_W-1])
      else $error("egress %0d receives due %0d after due %0d", port, move_due, last_due);
    end
  endgenerate

endmodule

bind cvy_rel cvy_rel_chk u_cvy_rel_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rel_init_done(rel_init_done),
    .now_ns(time_ns[17:0]),
    .epoch(epoch),
    .sta_out_valid(sta_out_valid),
    .sta_out_dest(sta_out_dest),
    .move_valid(move_valid),
    .move_dest(move_dest),
    .move_due(move_due),
    .move_epoch(move_epoch)
);
