module cvy_sta_pred_chk (
    clk,
    rst_n,
    scan_ptr,
    walk_ptr,
    read_grant,
    read_done,
    read_open,
    read_req,
    valid_s5,
    source_s5,
    idx_s5,
    prev_s5,
    req_valid,
    req_chain,
    live,
    wait_flag,
    stale,
    failed,
    no_bits,
    head_ptr,
    retire_ptr,
    stale_ready,
    stale_idx,
    stale_hit,
    fail_q,
    fail_idx_q,
    fail_bits_q,
    result_valid,
    result_idx,
    route_flat,
    route_group_q,
    fail_route,
    head_mask,
    retire_mask,
    head_above,
    all_granted
);

  `include "cvy_defs.vh"

  parameter DEPTH = ROQ_ETH_DEPTH;

  localparam IDX_W = $clog2(DEPTH);
  localparam PTR_W = ROQ_IDX_W + 1;
  localparam [1:0] REF_CHAIN = 2'd2;
  localparam COPIES = (DEPTH + 15) / 16;
  localparam LOW_W = IDX_W - IDX_W / 2;

  input wire clk;
  input wire rst_n;
  input wire [PTR_W-1:0] scan_ptr;
  input wire [PTR_W-1:0] walk_ptr;
  input wire read_grant;
  input wire read_done;
  input wire read_open;
  input wire read_req;
  input wire valid_s5;
  input wire [1:0] source_s5;
  input wire [IDX_W-1:0] idx_s5;
  input wire [IDX_W-1:0] prev_s5;
  input wire req_valid;
  input wire req_chain;
  input wire [DEPTH-1:0] live;
  input wire [DEPTH-1:0] wait_flag;
  input wire [DEPTH-1:0] stale;
  input wire [DEPTH-1:0] failed;
  input wire [DEPTH-1:0] no_bits;
  input wire [PTR_W-1:0] head_ptr;
  input wire [PTR_W-1:0] retire_ptr;
  input wire stale_ready;
  input wire [IDX_W-1:0] stale_idx;
  input wire [DEPTH-1:0] stale_hit;
  input wire fail_q;
  input wire [IDX_W-1:0] fail_idx_q;
  input wire fail_bits_q;
  input wire result_valid;
  input wire [IDX_W-1:0] result_idx;
  input wire [DEPTH*STATE_IDX_W-1:0] route_flat;
  input wire [IDX_W-LOW_W-1:0] route_group_q;
  input wire [STATE_IDX_W-1:0] fail_route;
  input wire [DEPTH-1:0] head_mask;
  input wire [DEPTH-1:0] retire_mask;
  input wire [COPIES-1:0] head_above;
  input wire [COPIES-1:0] all_granted;

  wire [PTR_W-1:0] ahead = scan_ptr - walk_ptr;
  wire [PTR_W-1:0] granted = head_ptr - retire_ptr;
  wire [IDX_W-1:0] stale_age = stale_idx - retire_ptr[IDX_W-1:0];
  wire [IDX_W-1:0] head_idx = head_ptr[IDX_W-1:0];
  wire [IDX_W-1:0] retire_idx = retire_ptr[IDX_W-1:0];
  wire [STATE_IDX_W-1:0] result_route = route_flat[result_idx*STATE_IDX_W+:STATE_IDX_W];
  logic [DEPTH-1:0] head_decode;
  logic [DEPTH-1:0] retire_decode;
  logic [STATE_IDX_W-1:0] result_route_q;

  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      head_decode[entry]   = (entry[IDX_W-1:0] >= head_idx);
      retire_decode[entry] = (entry[IDX_W-1:0] < retire_idx);
    end
  end

  always_ff @(posedge clk) begin
    result_route_q <= result_route;
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // the scan never trails the walk and never laps it
  a_scan_ahead :
  assert property (ahead <= DEPTH)
  else $error("scan %0d cycles ahead of the walk at %0d", $sampled(scan_ptr), $sampled(walk_ptr));

  // one read of the committed freshness at a time, answered once
  a_read_one :
  assert property (read_grant |-> !read_open && read_req);

  a_read_answer :
  assert property (read_done |-> read_open)
  else $error("read answered with none open");

  // an offered target is live and waits, and a chain names another live entry
  a_offer_claimed :
  assert property (valid_s5 |-> live[idx_s5] && wait_flag[idx_s5] && !stale[idx_s5])
  else $error("offered entry %0d is not claimed", $sampled(idx_s5));

  a_chain_live :
  assert property (req_valid && req_chain |-> source_s5 == REF_CHAIN && prev_s5 != idx_s5 &&
                   live[prev_s5])
  else
    $error(
        "entry %0d chained to entry %0d, which is not live", $sampled(idx_s5), $sampled(prev_s5)
    );

  // The re-prediction pick tests the commit grant as it was a cycle ago. The
  // entry it claims must still be outside the commit pipeline now.
  a_pick_ungranted :
  assert property (stale_ready |-> {{(PTR_W - IDX_W) {1'b0}}, stale_age} >= granted)
  else
    $error(
        "stale entry %0d picked in the commit pipeline, head %0d retire %0d",
        $sampled(stale_idx),
        $sampled(head_ptr),
        $sampled(retire_ptr)
    );

  a_pick_onehot :
  assert property (stale_ready |-> stale_hit == {{(DEPTH - 1) {1'b0}}, 1'b1} << stale_idx)
  else $error("stale pick %0d does not match its vector %h", $sampled(stale_idx), $sampled(stale_hit));

  // the received-bits flag taken with a failed result is still the entry's own
  a_fail_bits :
  assert property (fail_q |-> fail_bits_q == no_bits[fail_idx_q])
  else $error("received-bits flag of failed entry %0d changed", $sampled(fail_idx_q));

  // the route read across the register is the one of the result's entry
  a_route_group :
  assert property (route_group_q === fail_idx_q[IDX_W-1:LOW_W])
  else $error("route group %0d differs from index %0d", $sampled(route_group_q), $sampled(fail_idx_q));

  a_fail_route :
  assert property (result_valid |=> fail_route == result_route_q)
  else $error("route of result entry %0d read as %0d", $sampled(fail_idx_q), $sampled(fail_route));

  // the open-entry masks and flags follow the head and retire pointers
  a_head_mask :
  assert property (head_mask == head_decode)
  else $error("head mask %h, head %0d", $sampled(head_mask), $sampled(head_ptr));

  a_retire_mask :
  assert property (retire_mask == retire_decode)
  else $error("retire mask %h, retire %0d", $sampled(retire_mask), $sampled(retire_ptr));

  a_head_above :
  assert property (head_above == {COPIES{head_idx >= retire_idx}})
  else $error("head-above copies %b, head %0d retire %0d", $sampled(head_above),
              $sampled(head_ptr), $sampled(retire_ptr));

  a_all_granted :
  assert property (all_granted == {COPIES{granted[PTR_W-1:IDX_W] != '0}})
  else $error("all-granted copies %b, head %0d retire %0d", $sampled(all_granted),
              $sampled(head_ptr), $sampled(retire_ptr));

  // a PDU passed over for its failed MAC is claimed, unmarked and has its result
  a_failed_settled :
  assert property ((failed & (~live | stale | wait_flag)) == '0)
  else $error("failed entries %h not live, stale or waiting", $sampled(failed));

endmodule

bind cvy_sta_pred cvy_sta_pred_chk #(
    .DEPTH(DEPTH)
) u_cvy_sta_pred_chk (
    .clk(clk),
    .rst_n(rst_n),
    .scan_ptr(scan_ptr),
    .walk_ptr(walk_ptr),
    .read_grant(read_grant),
    .read_done(read_done),
    .read_open(read_open),
    .read_req(read_req),
    .valid_s5(valid_s5),
    .source_s5(source_s5),
    .idx_s5(idx_s5),
    .prev_s5(prev_s5),
    .req_valid(req_valid),
    .req_chain(req_chain),
    .live(live),
    .wait_flag(wait_flag),
    .stale(stale),
    .failed(failed),
    .no_bits(no_bits),
    .head_ptr(head_ptr),
    .retire_ptr(retire_ptr),
    .stale_ready(stale_ready),
    .stale_idx(stale_idx),
    .stale_hit(stale_hit),
    .fail_q(u_mark.fail_q),
    .fail_idx_q(u_mark.fail_idx_q),
    .fail_bits_q(u_mark.fail_bits_q),
    .result_valid(result_valid),
    .result_idx(result_idx),
    .route_flat(route_flat),
    .route_group_q(u_mark.route_group_q),
    .fail_route(u_mark.fail_route),
    .head_mask(u_mark.head_mask),
    .retire_mask(u_mark.retire_mask),
    .head_above(u_mark.head_above),
    .all_granted(u_mark.all_granted)
);
