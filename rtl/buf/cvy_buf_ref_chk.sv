module cvy_buf_ref_chk (
    clk,
    rst_n,
    init_done,
    ing_desc_wr_valid,
    ing_desc_wr_handle,
    ing_desc_wr_len,
    sta_ref_valid,
    sta_ref_handle,
    set_valid_s0,
    set_handle_s0,
    set_count_s0,
    dec_valid_s2,
    dec_handle_s2,
    dec_count_s2,
    old_sum_s2,
    limit_s2,
    ncell_s2,
    free_s2
);

  `include "cvy_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic init_done;
  input logic ing_desc_wr_valid;
  input logic [CELL_IDX_W-1:0] ing_desc_wr_handle;
  input logic [LEN_W-1:0] ing_desc_wr_len;
  input logic sta_ref_valid;
  input logic [CELL_IDX_W-1:0] sta_ref_handle;
  input logic set_valid_s0;
  input logic [CELL_IDX_W-1:0] set_handle_s0;
  input logic [PORT_W-1:0] set_count_s0;
  input logic dec_valid_s2;
  input logic [CELL_IDX_W-1:0] dec_handle_s2;
  input logic [PORT_W-1:0] dec_count_s2;
  input logic [PORT_W-1:0] old_sum_s2;
  input logic [PORT_W-1:0] limit_s2;
  input logic [NCELL_W-1:0] ncell_s2;
  input logic free_s2;

  // shadow of every handle's set count and decrement sum
  logic live_q[NUM_CELL];
  logic [PORT_W-1:0] count_q[NUM_CELL];
  logic [PORT_W:0] sum_q[NUM_CELL];
  logic shadow_live_s2;
  logic [PORT_W-1:0] shadow_count_s2;
  logic [PORT_W:0] shadow_sum_s2;
  logic [PORT_W:0] shadow_next_s2;
  logic [NCELL_W-1:0] cells_q[NUM_CELL];
  int desc_cells;

  // cells of a frame from its descriptor length, computed apart from the RTL
  assign desc_cells = (int'(ing_desc_wr_len) + CELL_BYTES - 1) / CELL_BYTES;

  always_ff @(posedge clk) begin
    if (ing_desc_wr_valid) begin
      cells_q[ing_desc_wr_handle] <= NCELL_W'((desc_cells == 0) ? 1 : desc_cells);
    end
  end

  assign shadow_live_s2  = live_q[dec_handle_s2];
  assign shadow_count_s2 = count_q[dec_handle_s2];
  assign shadow_sum_s2   = sum_q[dec_handle_s2];
  assign shadow_next_s2  = shadow_sum_s2 + dec_count_s2;

  // sets enter the shadow at s0, a decrement at s2 is at least as old, so
  // a set it depends on is already there
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < NUM_CELL; index++) begin
        live_q[index]  <= 1'b0;
        count_q[index] <= '0;
        sum_q[index]   <= '0;
      end
    end else begin
      if (dec_valid_s2 && shadow_live_s2) begin
        if (shadow_next_s2 >= {1'b0, shadow_count_s2}) begin
          live_q[dec_handle_s2] <= 1'b0;
          sum_q[dec_handle_s2]  <= '0;
        end else begin
          sum_q[dec_handle_s2] <= shadow_next_s2;
        end
      end
      if (set_valid_s0 && set_count_s0 != '0) begin
        live_q[set_handle_s0]  <= 1'b1;
        count_q[set_handle_s0] <= set_count_s0;
        sum_q[set_handle_s0]   <= '0;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_no_decrement_before_init :
  assert property (dec_valid_s2 |-> init_done)
  else $error("decrement taken before the sum sweep finished");

  a_dec_has_set :
  assert property (dec_valid_s2 |-> shadow_live_s2)
  else $error("decrement of handle %0d, which holds no references", $sampled(dec_handle_s2));

  // the set forwarding covers the set pipeline from s1 onward only
  a_set_window :
  assert property (dec_valid_s2 |-> !(set_valid_s0 && set_handle_s0 == dec_handle_s2) &&
      !(sta_ref_valid && sta_ref_handle == dec_handle_s2))
  else $error("decrement of handle %0d reads ahead of its set", $sampled(dec_handle_s2));

  a_set_not_live :
  assert property (set_valid_s0 |-> !live_q[set_handle_s0])
  else $error("handle %0d set again while it still holds references", $sampled(set_handle_s0));

  a_dec_nonzero :
  assert property (dec_valid_s2 |-> dec_count_s2 != '0)
  else $error("decrement of handle %0d by zero", $sampled(dec_handle_s2));

  a_no_underflow :
  assert property (dec_valid_s2 |-> {1'b0, old_sum_s2} + dec_count_s2 <= {1'b0, limit_s2})
  else
    $error(
        "handle %0d decremented by %0d with %0d of %0d taken, below zero",
        $sampled(
            dec_handle_s2
        ),
        $sampled(
            dec_count_s2
        ),
        $sampled(
            old_sum_s2
        ),
        $sampled(
            limit_s2
        )
    );

  a_limit_match :
  assert property (dec_valid_s2 && shadow_live_s2 |-> limit_s2 == shadow_count_s2)
  else
    $error(
        "handle %0d set count %0d, expected %0d",
        $sampled(
            dec_handle_s2
        ),
        $sampled(
            limit_s2
        ),
        $sampled(
            shadow_count_s2
        )
    );

  // a frame's first decrement sees the zero its predecessor left behind
  a_sum_zero_after_free :
  assert property (dec_valid_s2 && shadow_live_s2 && shadow_sum_s2 == '0 |-> old_sum_s2 == '0)
  else $error("handle %0d starts with a sum of %0d", $sampled(dec_handle_s2), $sampled(old_sum_s2));

  a_sum_match :
  assert property (dec_valid_s2 && shadow_live_s2 |-> {1'b0, old_sum_s2} == shadow_sum_s2)
  else
    $error(
        "handle %0d sum %0d, expected %0d",
        $sampled(
            dec_handle_s2
        ),
        $sampled(
            old_sum_s2
        ),
        $sampled(
            shadow_sum_s2
        )
    );

  a_free_on_last :
  assert property (dec_valid_s2 && shadow_live_s2 |-> free_s2 == (shadow_next_s2 == {1'b0, shadow_count_s2}))
  else $error("handle %0d freed out of step with its last reference", $sampled(dec_handle_s2));

  a_cells_match :
  assert property (dec_valid_s2 && shadow_live_s2 |-> ncell_s2 == cells_q[dec_handle_s2])
  else
    $error(
        "handle %0d holds %0d cells, expected %0d",
        $sampled(
            dec_handle_s2
        ),
        $sampled(
            ncell_s2
        ),
        $sampled(
            cells_q[dec_handle_s2]
        )
    );

  a_known :
  assert property (dec_valid_s2 |-> !$isunknown({old_sum_s2, limit_s2}))
  else $error("unknown count for handle %0d", $sampled(dec_handle_s2));

endmodule

bind cvy_buf_ref cvy_buf_ref_chk u_cvy_buf_ref_chk (.*);
