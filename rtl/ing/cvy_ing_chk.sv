module cvy_ing_chk (
    clk,
    rst_n,
    init_done,
    eth_rx_tdata,
    eth_rx_tkeep,
    eth_rx_tvalid,
    eth_rx_tready,
    eth_rx_tlast,
    eth_rx_tuser,
    can_rx_valid,
    can_rx_ready,
    can_rx_data,
    can_rx_last,
    can_rx_id,
    can_rx_ide,
    can_rx_fdf,
    can_rx_brs,
    can_rx_esi,
    can_rx_dlc,
    can_rx_stamp,
    buf_free_valid,
    buf_free_cell,
    ing_free_pop,
    ing_cell_wr_valid,
    ing_cell_wr_ready,
    ing_cell_wr_cell,
    ing_cell_wr_next,
    ing_desc_wr_valid,
    ing_desc_wr_handle,
    ing_abort_valid,
    ing_abort_ready,
    ing_abort_handle,
    ing_abort_ncell,
    ing_key_valid,
    ing_pdu_valid,
    ing_pdu_handle_valid,
    ing_pdu_handle,
    ing_pdu_len,
    ing_end_valid,
    sta_room,
    ing_drop_valid,
    ing_drop_reason
);

  `include "cvy_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic init_done;
  input logic [NUM_ETH*BEAT_W-1:0] eth_rx_tdata;
  input logic [NUM_ETH*KEEP_W-1:0] eth_rx_tkeep;
  input logic [NUM_ETH-1:0] eth_rx_tvalid;
  input logic [NUM_ETH-1:0] eth_rx_tready;
  input logic [NUM_ETH-1:0] eth_rx_tlast;
  input logic [NUM_ETH-1:0] eth_rx_tuser;
  input logic [NUM_CAN-1:0] can_rx_valid;
  input logic [NUM_CAN-1:0] can_rx_ready;
  input logic [NUM_CAN*BEAT_W-1:0] can_rx_data;
  input logic [NUM_CAN-1:0] can_rx_last;
  input logic [NUM_CAN*CAN_ID_W-1:0] can_rx_id;
  input logic [NUM_CAN-1:0] can_rx_ide;
  input logic [NUM_CAN-1:0] can_rx_fdf;
  input logic [NUM_CAN-1:0] can_rx_brs;
  input logic [NUM_CAN-1:0] can_rx_esi;
  input logic [NUM_CAN*DLC_W-1:0] can_rx_dlc;
  input logic [NUM_CAN*TIME_W-1:0] can_rx_stamp;
  input logic buf_free_valid;
  input logic [CELL_IDX_W-1:0] buf_free_cell;
  input logic ing_free_pop;
  input logic ing_cell_wr_valid;
  input logic ing_cell_wr_ready;
  input logic [CELL_IDX_W-1:0] ing_cell_wr_cell;
  input logic [CELL_IDX_W-1:0] ing_cell_wr_next;
  input logic ing_desc_wr_valid;
  input logic [CELL_IDX_W-1:0] ing_desc_wr_handle;
  input logic ing_abort_valid;
  input logic ing_abort_ready;
  input logic [CELL_IDX_W-1:0] ing_abort_handle;
  input logic [NCELL_W-1:0] ing_abort_ncell;
  input logic [NUM_CHAN-1:0] ing_key_valid;
  input logic [NUM_CHAN-1:0] ing_pdu_valid;
  input logic [NUM_CHAN-1:0] ing_pdu_handle_valid;
  input logic [NUM_CHAN*CELL_IDX_W-1:0] ing_pdu_handle;
  input logic [NUM_CHAN*LEN_W-1:0] ing_pdu_len;
  input logic [NUM_CHAN-1:0] ing_end_valid;
  input logic [NUM_CHAN-1:0] sta_room;
  input logic ing_drop_valid;
  input logic [REASON_W-1:0] ing_drop_reason;

  localparam int OPEN_W = 8;

  // Receive streams, rules the environment must keep. They are sampled
  // between the edges, where a testbench that drives on the edge cannot race
  // them. The properties read the ports themselves: Verilator updates a net
  // assigned from ports that a testbench wrote through VPI only at its next
  // evaluation, after the sampling at that falling edge, so a copy lags by
  // one cycle.
  for (genvar p = 0; p < NUM_ETH; p++) begin : g_eth
    eth_hold :
    assert property (@(negedge clk) disable iff (!rst_n)
        eth_rx_tvalid[p] && !eth_rx_tready[p] |=>
        eth_rx_tvalid[p] && $stable(
        eth_rx_tdata[p*BEAT_W+:BEAT_W]
    ) && $stable(
        eth_rx_tkeep[p*KEEP_W+:KEEP_W]
    ) && $stable(
        eth_rx_tlast[p]
    ) && $stable(
        eth_rx_tuser[p]
    ))
    else $error("Ethernet port %0d changed a beat that was not taken", p);

    eth_keep_full :
    assert property (@(negedge clk) disable iff (!rst_n)
        eth_rx_tvalid[p] && !eth_rx_tlast[p] |-> eth_rx_tkeep[p*KEEP_W+:KEEP_W] == {KEEP_W{1'b1}})
    else $error("Ethernet port %0d: partial beat before the last", p);

    eth_keep_last :
    assert property (@(negedge clk) disable iff (!rst_n)
        eth_rx_tvalid[p] && eth_rx_tlast[p] |-> eth_rx_tkeep[p*KEEP_W+:KEEP_W] != '0 &&
        ((eth_rx_tkeep[p*KEEP_W+:KEEP_W] + 1'b1) & eth_rx_tkeep[p*KEEP_W+:KEEP_W]) == '0)
    else $error("Ethernet port %0d: last beat bytes not contiguous from byte 0", p);

    eth_ready_init :
    assert property (@(posedge clk) disable iff (!rst_n) eth_rx_tready[p] |-> $past(init_done))
    else $error("Ethernet port %0d ready before initialization", p);
  end

  for (genvar b = 0; b < NUM_CAN; b++) begin : g_can
    can_hold :
    assert property (@(negedge clk) disable iff (!rst_n)
        can_rx_valid[b] && !can_rx_ready[b] |=> can_rx_valid[b] && $stable(
        {
          can_rx_data[b*BEAT_W+:BEAT_W],
          can_rx_id[b*CAN_ID_W+:CAN_ID_W],
          can_rx_dlc[b*DLC_W+:DLC_W],
          can_rx_stamp[b*TIME_W+:TIME_W],
          can_rx_last[b],
          can_rx_ide[b],
          can_rx_fdf[b],
          can_rx_brs[b],
          can_rx_esi[b]
        }
    ))
    else $error("CAN bus %0d changed a beat that was not taken", b);

    can_ready_init :
    assert property (@(posedge clk) disable iff (!rst_n) can_rx_ready[b] |-> $past(init_done))
    else $error("CAN bus %0d ready before initialization", b);
  end

  can_one_bus :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(can_rx_ready))
  else $error("CAN adapter ready on several buses");

  // messages per channel: a key per entry, its PDU message, then an end
  logic [OPEN_W-1:0] wait_pdu[NUM_CHAN];
  logic [OPEN_W-1:0] wait_end[NUM_CHAN];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CHAN; c++) begin
        wait_pdu[c] <= '0;
        wait_end[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CHAN; c++) begin
        wait_pdu[c] <= wait_pdu[c] + ing_key_valid[c] - ing_pdu_valid[c];
        wait_end[c] <= ing_end_valid[c] ? '0 : wait_end[c] + ing_key_valid[c];
      end
    end
  end

  for (genvar c = 0; c < NUM_CHAN; c++) begin : g_chan
    key_room :
    assert property (@(posedge clk) disable iff (!rst_n) ing_key_valid[c] |-> sta_room[c])
    else $error("channel %0d sent a key without room", c);

    pdu_after_key :
    assert property (@(posedge clk) disable iff (!rst_n)
        ing_pdu_valid[c] |-> wait_pdu[c] + ing_key_valid[c] != '0)
    else $error("channel %0d PDU message without a pending key", c);

    end_closes :
    assert property (@(posedge clk) disable iff (!rst_n)
        ing_end_valid[c] |-> wait_end[c] + ing_key_valid[c] != '0 &&
                             wait_pdu[c] + ing_key_valid[c] - ing_pdu_valid[c] == '0)
    else $error("channel %0d end message with no entry or before a PDU message", c);
  end

  drop_reason :
  assert property (@(posedge clk) disable iff (!rst_n) ing_drop_valid |-> ing_drop_reason != RSN_NONE)
  else $error("ingress drop without a reason");

  pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ing_free_pop |-> buf_free_valid)
  else $error("pop from an empty free list");

  // cells the ingress holds: popped, not yet aborted or handed to a PDU message
  bit held[NUM_CELL];
  bit link_ok[NUM_CELL];
  logic [CELL_IDX_W-1:0] link[NUM_CELL];

  function automatic bit chain_held(input logic [CELL_IDX_W-1:0] first, input int count);
    logic [CELL_IDX_W-1:0] walk;
    walk = first;
    for (int i = 0; i < count; i++) begin
      if (!held[walk]) return 1'b0;
      if (i < count - 1) begin
        if (!link_ok[walk]) return 1'b0;
        walk = link[walk];
      end
    end
    return 1'b1;
  endfunction

  function automatic int cells_of(input logic [LEN_W-1:0] length);
    return (length == '0) ? 1 : (int'(length) + CELL_BYTES - 1) / CELL_BYTES;
  endfunction

  wire wr_fire = ing_cell_wr_valid && ing_cell_wr_ready;
  wire abort_fire = ing_abort_valid && ing_abort_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_CELL; i++) begin
        held[i] <= 1'b0;
        link_ok[i] <= 1'b0;
      end
    end else begin
      // checked against the holdings before this cycle's changes
      if (wr_fire) begin
        write_held :
        assert (held[ing_cell_wr_cell])
        else $error("cell %0d written but not popped by the ingress", ing_cell_wr_cell);
      end
      if (ing_desc_wr_valid) begin
        desc_held :
        assert (held[ing_desc_wr_handle])
        else $error("descriptor of cell %0d that the ingress does not hold", ing_desc_wr_handle);
      end
      if (abort_fire) begin
        abort_known :
        assert (ing_abort_ncell != '0 && chain_held(ing_abort_handle, int'(ing_abort_ncell)))
        else
          $error(
              "abort of chain %0d (%0d cells) that the ingress does not hold",
              ing_abort_handle,
              ing_abort_ncell
          );
      end
      for (int c = 0; c < NUM_CHAN; c++) begin
        if (ing_pdu_valid[c] && ing_pdu_handle_valid[c]) begin
          handed_over_held :
          assert (chain_held(
              ing_pdu_handle[c*CELL_IDX_W+:CELL_IDX_W], cells_of(ing_pdu_len[c*LEN_W+:LEN_W])
          ))
          else $error("channel %0d PDU message names a chain the ingress does not hold", c);
        end
      end

      if (ing_free_pop && buf_free_valid) begin
        held[buf_free_cell] <= 1'b1;
        link_ok[buf_free_cell] <= 1'b0;
      end
      if (wr_fire) begin
        link[ing_cell_wr_cell] <= ing_cell_wr_next;
        link_ok[ing_cell_wr_cell] <= 1'b1;
      end
      if (abort_fire) begin
        release_chain(ing_abort_handle, int'(ing_abort_ncell));
      end
      for (int c = 0; c < NUM_CHAN; c++) begin
        if (ing_pdu_valid[c] && ing_pdu_handle_valid[c]) begin
          release_chain(ing_pdu_handle[c*CELL_IDX_W+:CELL_IDX_W], cells_of(
                        ing_pdu_len[c*LEN_W+:LEN_W]));
        end
      end
    end
  end

  task automatic release_chain(input logic [CELL_IDX_W-1:0] first, input int count);
    logic [CELL_IDX_W-1:0] walk;
    walk = first;
    for (int i = 0; i < count; i++) begin
      held[walk] <= 1'b0;
      if (i < count - 1) walk = link[walk];
    end
  endtask

endmodule

bind cvy_ing cvy_ing_chk u_ing_chk (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .eth_rx_tdata(eth_rx_tdata),
    .eth_rx_tkeep(eth_rx_tkeep),
    .eth_rx_tvalid(eth_rx_tvalid),
    .eth_rx_tready(eth_rx_tready),
    .eth_rx_tlast(eth_rx_tlast),
    .eth_rx_tuser(eth_rx_tuser),
    .can_rx_valid(can_rx_valid),
    .can_rx_ready(can_rx_ready),
    .can_rx_data(can_rx_data),
    .can_rx_last(can_rx_last),
    .can_rx_id(can_rx_id),
    .can_rx_ide(can_rx_ide),
    .can_rx_fdf(can_rx_fdf),
    .can_rx_brs(can_rx_brs),
    .can_rx_esi(can_rx_esi),
    .can_rx_dlc(can_rx_dlc),
    .can_rx_stamp(can_rx_stamp),
    .buf_free_valid(buf_free_valid),
    .buf_free_cell(buf_free_cell),
    .ing_free_pop(ing_free_pop),
    .ing_cell_wr_valid(ing_cell_wr_valid),
    .ing_cell_wr_ready(ing_cell_wr_ready),
    .ing_cell_wr_cell(ing_cell_wr_cell),
    .ing_cell_wr_next(ing_cell_wr_next),
    .ing_desc_wr_valid(ing_desc_wr_valid),
    .ing_desc_wr_handle(ing_desc_wr_handle),
    .ing_abort_valid(ing_abort_valid),
    .ing_abort_ready(ing_abort_ready),
    .ing_abort_handle(ing_abort_handle),
    .ing_abort_ncell(ing_abort_ncell),
    .ing_key_valid(ing_key_valid),
    .ing_pdu_valid(ing_pdu_valid),
    .ing_pdu_handle_valid(ing_pdu_handle_valid),
    .ing_pdu_handle(ing_pdu_handle),
    .ing_pdu_len(ing_pdu_len),
    .ing_end_valid(ing_end_valid),
    .sta_room(sta_room),
    .ing_drop_valid(ing_drop_valid),
    .ing_drop_reason(ing_drop_reason)
);
