module cvy_egr_decmerge_chk #(
    parameter NUM = 20,
    parameter GROUPS = 64,
    parameter GROUP_W = 6,
    parameter SLOT_W = 6,
    parameter OUT_DEPTH = 8,
    parameter OUT_PTR_W = 3,
    parameter OUT_USED_W = 4
) (
    clk,
    rst_n,
    drop_valid,
    drop_handle,
    done_valid,
    done_handle,
    group_pending,
    read_valid_s3,
    read_group_s3,
    read_slot_s3,
    merge_valid_s4,
    merge_handle_s4,
    merge_bits_s4,
    count_valid_s5,
    count_bits_s5,
    count_ones_s5,
    out_push,
    out_pop,
    out_fifo_count,
    out_rd_ptr,
    out_used,
    reserved,
    reserved_ref,
    out_valid,
    out_ready,
    out_handle,
    out_count
);

  `include "cvy_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [NUM-1:0] drop_valid;
  input logic [NUM*CELL_IDX_W-1:0] drop_handle;
  input logic [NUM-1:0] done_valid;
  input logic [NUM*CELL_IDX_W-1:0] done_handle;
  input logic [GROUPS-1:0] group_pending;
  input logic read_valid_s3;
  input logic [GROUP_W-1:0] read_group_s3;
  input logic [SLOT_W-1:0] read_slot_s3;
  input logic merge_valid_s4;
  input logic [CELL_IDX_W-1:0] merge_handle_s4;
  input logic [NUM-1:0] merge_bits_s4;
  input logic count_valid_s5;
  input logic [NUM-1:0] count_bits_s5;
  input logic [PORT_W-1:0] count_ones_s5;
  input logic out_push;
  input logic out_pop;
  input logic [OUT_DEPTH*PORT_W-1:0] out_fifo_count;
  input logic [OUT_PTR_W-1:0] out_rd_ptr;
  input logic [OUT_USED_W-1:0] out_used;
  input logic [OUT_USED_W-1:0] reserved;
  input logic [OUT_USED_W-1:0] reserved_ref;
  input logic out_valid;
  input logic out_ready;
  input logic [CELL_IDX_W-1:0] out_handle;
  input logic [PORT_W-1:0] out_count;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // shadow of the pending table, kept from the ports alone
  logic [NUM-1:0] shadow_q[NUM_CELL];
  logic [NUM-1:0] snap_q;
  logic [CELL_IDX_W-1:0] snap_handle_q;
  logic [CELL_IDX_W-1:0] read_handle;
  longint shadow_total;
  longint accepted;
  longint returned;
  longint held;

  assign read_handle = {read_group_s3, read_slot_s3};

  // a bit that is set again before it was read would lose a decrement
  logic [NUM-1:0] drop_twice;
  logic [NUM-1:0] done_twice;
  longint sets;

  always_comb begin
    sets = 0;
    for (int e = 0; e < NUM; e++) begin
      drop_twice[e] = drop_valid[e] && shadow_q[drop_handle[e*CELL_IDX_W+:CELL_IDX_W]][e] &&
          !(read_valid_s3 && drop_handle[e*CELL_IDX_W+:CELL_IDX_W] == read_handle);
      done_twice[e] = done_valid[e] && ((shadow_q[done_handle[e*CELL_IDX_W+:CELL_IDX_W]][e] &&
          !(read_valid_s3 && done_handle[e*CELL_IDX_W+:CELL_IDX_W] == read_handle)) ||
          (drop_valid[e] && drop_handle[e*CELL_IDX_W+:CELL_IDX_W] ==
          done_handle[e*CELL_IDX_W+:CELL_IDX_W]));
      sets += longint'(drop_valid[e]) + longint'(done_valid[e]);
    end
  end

  a_no_double_set :
  assert property (drop_twice == '0 && done_twice == '0)
  else
    $error(
        "decrement set again while pending, drops %b, sent %b",
        $sampled(
            drop_twice
        ),
        $sampled(
            done_twice
        )
    );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int h = 0; h < NUM_CELL; h++) shadow_q[h] <= '0;
      snap_q <= '0;
      snap_handle_q <= '0;
      shadow_total <= 0;
      accepted <= 0;
      returned <= 0;
    end else begin
      if (read_valid_s3) begin
        snap_q <= shadow_q[read_handle];
        snap_handle_q <= read_handle;
        shadow_q[read_handle] <= '0;
      end
      for (int e = 0; e < NUM; e++) begin
        if (drop_valid[e]) begin
          shadow_q[drop_handle[e*CELL_IDX_W+:CELL_IDX_W]][e] <= 1'b1;
        end
        if (done_valid[e]) begin
          shadow_q[done_handle[e*CELL_IDX_W+:CELL_IDX_W]][e] <= 1'b1;
        end
      end
      shadow_total <= shadow_total + sets - (read_valid_s3 ? longint'($countones(
          shadow_q[read_handle]
      )) : 0);
      accepted <= accepted + sets;
      if (out_pop) begin
        returned <= returned + longint'(out_count);
      end
    end
  end

  // the merged row is exactly the shadow's row at the read
  a_read_matches :
  assert property (merge_valid_s4 |-> merge_bits_s4 == snap_q && merge_handle_s4 == snap_handle_q)
  else
    $error(
        "handle %0d read as %b, shadow holds %b",
        $sampled(
            merge_handle_s4
        ),
        $sampled(
            merge_bits_s4
        ),
        $sampled(
            snap_q
        )
    );

  a_read_not_empty :
  assert property (merge_valid_s4 |-> merge_bits_s4 != '0);

  a_count_matches :
  assert property (count_valid_s5 |-> count_ones_s5 == $countones(count_bits_s5));

  // output queue
  a_queue_room :
  assert property (out_push |-> out_used < OUT_DEPTH || out_pop);

  a_used_range :
  assert property (out_used <= OUT_DEPTH);

  // credit register against the stage flags and the queue
  a_reserved :
  assert property (reserved == reserved_ref && reserved <= OUT_DEPTH);

  a_out_count_range :
  assert property (out_valid |-> out_count >= 1 && out_count <= NUM)
  else $error("decrement of handle %0d by %0d", $sampled(out_handle), $sampled(out_count));

  a_out_stable :
  assert property (out_valid && !out_ready |=> out_valid && $stable({out_handle, out_count}));

  // every decrement taken in leaves in exactly one count
  always_comb begin
    held = shadow_total;
    if (merge_valid_s4) held += $countones(merge_bits_s4);
    if (count_valid_s5) held += $countones(count_bits_s5);
    for (int k = 0; k < OUT_DEPTH; k++) begin
      if (k < out_used) begin
        held += longint'(out_fifo_count[((32'(out_rd_ptr)+k)%OUT_DEPTH)*PORT_W+:PORT_W]);
      end
    end
  end

  a_conserved :
  assert property (accepted - returned == held)
  else $error("%0d outstanding, %0d held", $sampled(accepted - returned), $sampled(held));

  // a table that shows nothing pending holds nothing
  a_drained :
  assert property (group_pending == '0 |-> shadow_total == 0)
  else $error("%0d decrements held in the shadow, none in the table", $sampled(shadow_total));

endmodule

bind cvy_egr_decmerge cvy_egr_decmerge_chk #(
    .NUM(NUM),
    .GROUPS(GROUPS),
    .GROUP_W(GROUP_W),
    .SLOT_W(SLOT_W),
    .OUT_DEPTH(OUT_DEPTH),
    .OUT_PTR_W(OUT_PTR_W),
    .OUT_USED_W(OUT_USED_W)
) u_decmerge_chk (
    .clk(clk),
    .rst_n(rst_n),
    .drop_valid(drop_valid),
    .drop_handle(drop_handle),
    .done_valid(done_valid),
    .done_handle(done_handle),
    .group_pending(group_pending),
    .read_valid_s3(read_valid_s3),
    .read_group_s3(read_group_s3),
    .read_slot_s3(read_slot_s3),
    .merge_valid_s4(merge_valid_s4),
    .merge_handle_s4(merge_handle_s4),
    .merge_bits_s4(merge_bits_s4),
    .count_valid_s5(count_valid_s5),
    .count_bits_s5(count_bits_s5),
    .count_ones_s5(count_ones_s5),
    .out_push(out_push),
    .out_pop(out_pop),
    .out_fifo_count(out_fifo_count),
    .out_rd_ptr(out_rd_ptr),
    .out_used(out_used),
    .reserved(reserved),
    .reserved_ref(out_used + view_valid_s1 + find_valid_s2 + read_valid_s3 + merge_valid_s4 +
        count_valid_s5),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_handle(out_handle),
    .out_count(out_count)
);
