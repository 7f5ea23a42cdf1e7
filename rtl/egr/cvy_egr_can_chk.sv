module cvy_egr_can_chk (
    clk,
    rst_n,
    enq_valid,
    enq_entry,
    desc_req_valid,
    desc_req_ready,
    desc_req_handle,
    desc_rsp_valid,
    desc_rsp_data,
    rd_req_valid,
    rd_req_ready,
    rd_req_cell,
    rd_rsp_valid,
    drop_dec_valid,
    drop_dec_handle,
    done_dec_valid,
    done_dec_handle,
    drop_valid,
    sent_valid,
    can_tx_valid,
    can_tx_ready,
    can_tx_data,
    can_tx_last,
    can_tx_error,
    can_tx_id,
    can_tx_ide,
    can_tx_fdf,
    can_tx_brs,
    can_tx_esi,
    can_tx_dlc,
    in_valid_s1,
    in_valid_s2,
    q_valid,
    frame_open
);

  `include "cvy_defs.vh"

  localparam HDR_W = CAN_ID_W + 4 + DLC_W;

  input logic clk;
  input logic rst_n;
  input logic enq_valid;
  input logic [ENQ_W-1:0] enq_entry;
  input logic desc_req_valid;
  input logic desc_req_ready;
  input logic [CELL_IDX_W-1:0] desc_req_handle;
  input logic desc_rsp_valid;
  input logic [DESC_W-1:0] desc_rsp_data;
  input logic rd_req_valid;
  input logic rd_req_ready;
  input logic [CELL_IDX_W-1:0] rd_req_cell;
  input logic rd_rsp_valid;
  input logic drop_dec_valid;
  input logic [CELL_IDX_W-1:0] drop_dec_handle;
  input logic done_dec_valid;
  input logic [CELL_IDX_W-1:0] done_dec_handle;
  input logic drop_valid;
  input logic sent_valid;
  input logic can_tx_valid;
  input logic can_tx_ready;
  input logic [BEAT_W-1:0] can_tx_data;
  input logic can_tx_last;
  input logic can_tx_error;
  input logic [CAN_ID_W-1:0] can_tx_id;
  input logic can_tx_ide;
  input logic can_tx_fdf;
  input logic can_tx_brs;
  input logic can_tx_esi;
  input logic [DLC_W-1:0] can_tx_dlc;
  input logic in_valid_s1;
  input logic in_valid_s2;
  input logic [CANQ_DEPTH-1:0] q_valid;
  input logic frame_open;

  logic [HDR_W-1:0] header;
  logic tx_accept;

  assign header = {can_tx_id, can_tx_ide, can_tx_fdf, can_tx_brs, can_tx_esi, can_tx_dlc};
  assign tx_accept = can_tx_valid && can_tx_ready;

  function automatic int dlc_len(logic [DLC_W-1:0] dlc, logic fdf);
    if (dlc <= 8) return int'(dlc);
    if (!fdf) return 8;
    case (dlc)
      9: return 12;
      10: return 16;
      11: return 20;
      12: return 24;
      13: return 32;
      14: return 48;
      default: return 64;
    endcase
  endfunction

  function automatic int beat_count(int len);
    return len == 0 ? 1 : (len + 7) / 8;
  endfunction

  // handshakes hold until taken
  a_desc_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_req_valid && !desc_req_ready |=> desc_req_valid && $stable(
      desc_req_handle
  ));

  a_rd_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      rd_req_cell
  ));

  a_can_tx_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      can_tx_valid && !can_tx_ready |=> can_tx_valid && $stable(
      can_tx_data
  ) && $stable(
      header
  ) && $stable(
      can_tx_last
  ) && $stable(
      can_tx_error
  ));

  // only PDUs reach a CAN bus
  a_enq_pdu :
  assert property (@(posedge clk) disable iff (!rst_n)
      enq_valid |-> enq_entry[ENQ_KIND_BIT] == KIND_PDU);

  a_desc_pdu :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_rsp_valid |-> desc_rsp_data[DESC_KIND_BIT] == KIND_PDU &&
      desc_rsp_data[DESC_LEN_LSB+:LEN_W] <= 64);

  // one request outstanding per read port
  logic desc_open;
  logic rd_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_open <= 1'b0;
      rd_open   <= 1'b0;
    end else begin
      if (desc_req_valid && desc_req_ready) desc_open <= 1'b1;
      else if (desc_rsp_valid) desc_open <= 1'b0;
      if (rd_req_valid && rd_req_ready) rd_open <= 1'b1;
      else if (rd_rsp_valid) rd_open <= 1'b0;
    end
  end

  a_desc_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_req_valid && desc_req_ready |-> !desc_open);

  a_rd_one :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req_valid && rd_req_ready |-> !rd_open);

  a_desc_rsp_asked :
  assert property (@(posedge clk) disable iff (!rst_n) desc_rsp_valid |-> desc_open);

  a_rd_rsp_asked :
  assert property (@(posedge clk) disable iff (!rst_n) rd_rsp_valid |-> rd_open);

  // frame shape on the bus: one error beat first, then whole frames
  logic tx_started;
  logic tx_mid;
  logic [HDR_W-1:0] tx_header;
  int tx_beats;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_started <= 1'b0;
      tx_mid <= 1'b0;
      tx_beats <= 0;
    end else if (tx_accept) begin
      if (!tx_started) begin
        a_reset_beat :
        assert (can_tx_error && can_tx_last && can_tx_data == '0 && header == '0)
        else $error("first beat after reset is not a clean error beat");
        tx_started <= 1'b1;
      end else begin
        a_no_error :
        assert (!can_tx_error)
        else $error("error beat after the first frame started");

        if (tx_mid) begin
          a_header_held :
          assert (header == tx_header)
          else $error("header changed inside a frame");
        end

        for (int b = 0; b < BEAT_W / 8; b++) begin
          a_zero_tail :
          assert (tx_beats * 8 + b < dlc_len(
              can_tx_dlc, can_tx_fdf
          ) || can_tx_data[b*8+:8] == 8'h00)
          else $error("byte %0d of beat %0d is past the length and not zero", b, tx_beats);
        end

        if (can_tx_last) begin
          a_beat_count :
          assert (tx_beats + 1 == beat_count(dlc_len(can_tx_dlc, can_tx_fdf)))
          else $error("frame of %0d beats for dlc %0d", tx_beats + 1, can_tx_dlc);
          tx_mid   <= 1'b0;
          tx_beats <= 0;
        end else begin
          tx_mid    <= 1'b1;
          tx_header <= header;
          tx_beats  <= tx_beats + 1;
        end
      end
    end
  end

  // every enqueued frame is decremented exactly once
  logic [NUM_CELL-1:0] held;
  longint enq_total;
  longint dec_total;
  longint drop_total;
  longint sent_total;
  int in_flight;

  function automatic int count_inside(logic [CANQ_DEPTH-1:0] valid, logic s1, logic s2, logic open,
                                      logic drop_out, logic done_out);
    int count;
    count = 0;
    for (int i = 0; i < CANQ_DEPTH; i++) count += int'(valid[i]);
    return count + int'(s1) + int'(s2) + int'(open) + int'(drop_out) + int'(done_out);
  endfunction

  assign in_flight = count_inside(
      q_valid, in_valid_s1, in_valid_s2, frame_open, drop_dec_valid, done_dec_valid
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
      enq_total <= 0;
      dec_total <= 0;
      drop_total <= 0;
      sent_total <= 0;
    end else begin
      if (enq_valid) begin
        a_enq_fresh :
        assert (!held[enq_entry[ENQ_HANDLE_LSB+:CELL_IDX_W]])
        else $error("handle %0d enqueued while still held", enq_entry[ENQ_HANDLE_LSB+:CELL_IDX_W]);
      end
      if (drop_dec_valid) begin
        a_drop_held :
        assert (held[drop_dec_handle])
        else $error("drop decrement of handle %0d that is not held", drop_dec_handle);
      end
      if (done_dec_valid) begin
        a_done_held :
        assert (held[done_dec_handle])
        else $error("sent decrement of handle %0d that is not held", done_dec_handle);
      end
      if (drop_dec_valid) held[drop_dec_handle] <= 1'b0;
      if (done_dec_valid) held[done_dec_handle] <= 1'b0;
      if (enq_valid) held[enq_entry[ENQ_HANDLE_LSB+:CELL_IDX_W]] <= 1'b1;
      enq_total  <= enq_total + enq_valid;
      dec_total  <= dec_total + drop_dec_valid + done_dec_valid;
      drop_total <= drop_total + drop_valid;
      sent_total <= sent_total + sent_valid;
    end
  end

  a_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) enq_total - dec_total == longint'(in_flight))
  else $error("%0d enqueued, %0d decremented, %0d inside", enq_total, dec_total, in_flight);

  a_outcomes :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_flight == 0 |-> drop_total + sent_total == dec_total);

endmodule

bind cvy_egr_can cvy_egr_can_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .enq_valid(enq_valid),
    .enq_entry(enq_entry),
    .desc_req_valid(desc_req_valid),
    .desc_req_ready(desc_req_ready),
    .desc_req_handle(desc_req_handle),
    .desc_rsp_valid(desc_rsp_valid),
    .desc_rsp_data(desc_rsp_data),
    .rd_req_valid(rd_req_valid),
    .rd_req_ready(rd_req_ready),
    .rd_req_cell(rd_req_cell),
    .rd_rsp_valid(rd_rsp_valid),
    .drop_dec_valid(drop_dec_valid),
    .drop_dec_handle(drop_dec_handle),
    .done_dec_valid(done_dec_valid),
    .done_dec_handle(done_dec_handle),
    .drop_valid(drop_valid),
    .sent_valid(sent_valid),
    .can_tx_valid(can_tx_valid),
    .can_tx_ready(can_tx_ready),
    .can_tx_data(can_tx_data),
    .can_tx_last(can_tx_last),
    .can_tx_error(can_tx_error),
    .can_tx_id(can_tx_id),
    .can_tx_ide(can_tx_ide),
    .can_tx_fdf(can_tx_fdf),
    .can_tx_brs(can_tx_brs),
    .can_tx_esi(can_tx_esi),
    .can_tx_dlc(can_tx_dlc),
    .in_valid_s1(u_queue.in_valid_s1),
    .in_valid_s2(u_queue.in_valid_s2),
    .q_valid(u_queue.q_valid),
    .frame_open(u_tx.frame_open)
);
