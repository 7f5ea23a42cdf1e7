module cvy_egr_can_tx (
    clk,
    rst_n,
    head_valid,
    head_prio,
    head_handle,
    pop,
    free_next,
    desc_req_valid,
    desc_req_ready,
    desc_req_handle,
    desc_rsp_valid,
    desc_rsp_data,
    rd_req_valid,
    rd_req_ready,
    rd_req_cell,
    rd_rsp_valid,
    rd_rsp_data,
    rd_rsp_next,
    done_valid,
    done_ready,
    done_handle,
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
    can_tx_dlc
);

  `include "cvy_defs.vh"

  localparam FRAME_W = 2 * CELL_W;
  localparam BEAT_BYTES = BEAT_W / 8;
  localparam BEAT_IDX_W = 3;
  localparam FLEN_W = 7;
  localparam STD_ID_W = 11;
  localparam EXT_LOW_W = 18;
  localparam PRIO_IDE_BIT = EXT_LOW_W;
  localparam HDR_W = CAN_ID_W + 4 + DLC_W;
  localparam OUT_W = BEAT_W + HDR_W;
  localparam GROUP_W = 16;
  localparam GROUPS = (OUT_W + GROUP_W - 1) / GROUP_W;

  input clk;
  input rst_n;
  input head_valid;
  input [CAN_PRIO_W-1:0] head_prio;
  input [CELL_IDX_W-1:0] head_handle;
  output pop;
  output free_next;
  output reg desc_req_valid;
  input desc_req_ready;
  output [CELL_IDX_W-1:0] desc_req_handle;
  input desc_rsp_valid;
  input [DESC_W-1:0] desc_rsp_data;
  output reg rd_req_valid;
  input rd_req_ready;
  output reg [CELL_IDX_W-1:0] rd_req_cell;
  input rd_rsp_valid;
  input [CELL_W-1:0] rd_rsp_data;
  input [CELL_IDX_W-1:0] rd_rsp_next;
  output reg done_valid;
  input done_ready;
  output [CELL_IDX_W-1:0] done_handle;
  output reg sent_valid;
  output reg can_tx_valid;
  input can_tx_ready;
  output [BEAT_W-1:0] can_tx_data;
  output reg can_tx_last;
  output reg can_tx_error;
  output [CAN_ID_W-1:0] can_tx_id;
  output can_tx_ide;
  output can_tx_fdf;
  output can_tx_brs;
  output can_tx_esi;
  output [DLC_W-1:0] can_tx_dlc;

  // frame in hand, from pop until its decrement is handed over
  reg frame_open;
  reg beats_open;
  reg [CAN_PRIO_W-1:0] frame_prio;
  reg [CELL_IDX_W-1:0] frame_handle;

  reg desc_have;
  reg [FLEN_W-1:0] frame_len;
  reg frame_fdf;
  reg frame_brs;
  reg frame_esi;

  reg cell0_have;
  reg cell1_have;
  reg cell1_asked;
  reg [CELL_IDX_W-1:0] cell1_index;
  reg [FRAME_W-1:0] frame_data;

  reg [BEAT_IDX_W-1:0] beat;
  reg [BEAT_BYTES-1:0] beat_keep;
  reg err_pending;

  // Output beat and header, loaded in groups of 16 bits. Each group has a
  // register copy of the beat's readiness, taken from the next values, so
  // that the port's ready flag meets only the last gate of each enable. The
  // last copy serves the beat counter and the output flags. The copies
  // carry keep, or synthesis joins them.
  reg [OUT_W-1:0] out_beat;
  (* keep *) reg [GROUPS:0] beat_ready;

  wire desc_have_next;
  wire cell0_have_next;
  wire cell1_have_next;
  wire beats_open_next;
  wire [BEAT_IDX_W-1:0] beat_next;
  wire cell_ready_next;
  wire ready_next;
  wire [OUT_W-1:0] out_next;

  wire out_free;
  wire out_accept;
  wire need_cell1;
  wire beat_load;
  wire beat_is_last;
  wire [FLEN_W-1:0] beat_end;
  wire [FLEN_W-1:0] len_next;
  wire [BEAT_W-1:0] beat_raw;
  wire [BEAT_W-1:0] beat_data;
  wire [DLC_W-1:0] frame_dlc;
  wire [CAN_ID_W-1:0] frame_id;
  wire frame_ide;
  wire frame_sent;

  function [BEAT_BYTES-1:0] keep_mask;
    input [BEAT_IDX_W-1:0] at;
    input [FLEN_W-1:0] len;
    integer i;
    begin
      keep_mask = {BEAT_BYTES{1'b0}};
      for (i = 0; i < BEAT_BYTES; i = i + 1) begin
        keep_mask[i] = {1'b0, at, i[2:0]} < len;
      end
    end
  endfunction

  function [DLC_W-1:0] len_to_dlc;
    input [FLEN_W-1:0] len;
    begin
      if (len <= 7'd8) len_to_dlc = len[DLC_W-1:0];
      else if (len <= 7'd12) len_to_dlc = 4'd9;
      else if (len <= 7'd16) len_to_dlc = 4'd10;
      else if (len <= 7'd20) len_to_dlc = 4'd11;
      else if (len <= 7'd24) len_to_dlc = 4'd12;
      else if (len <= 7'd32) len_to_dlc = 4'd13;
      else if (len <= 7'd48) len_to_dlc = 4'd14;
      else len_to_dlc = 4'd15;
    end
  endfunction

  // take the head
  assign pop = head_valid & ~frame_open;

  always @(posedge clk) begin
    if (pop) begin
      frame_prio   <= head_prio;
      frame_handle <= head_handle;
    end
  end

  // descriptor read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_req_valid <= 1'b0;
      desc_have <= 1'b0;
    end else begin
      if (pop) begin
        desc_req_valid <= 1'b1;
      end else if (desc_req_ready) begin
        desc_req_valid <= 1'b0;
      end

      desc_have <= desc_have_next;
    end
  end

  assign desc_req_handle = frame_handle;
  assign desc_have_next = ~pop & (desc_have | desc_rsp_valid);

  // lengths above 64 cannot reach a CAN bus, so only the low bits are kept
  always @(posedge clk) begin
    if (desc_rsp_valid) begin
      frame_len <= desc_rsp_data[DESC_LEN_LSB+:FLEN_W];
      frame_fdf <= desc_rsp_data[DESC_FDF_BIT];
      frame_brs <= desc_rsp_data[DESC_BRS_BIT];
      frame_esi <= desc_rsp_data[DESC_ESI_BIT];
    end
  end

  // cell reads, the second one once the first has named it
  assign need_cell1 = frame_len > CELL_BYTES;
  assign cell0_have_next = ~pop & (cell0_have | rd_rsp_valid);
  assign cell1_have_next = ~pop & (cell1_have | (rd_rsp_valid & cell0_have));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req_valid <= 1'b0;
      cell0_have   <= 1'b0;
      cell1_have   <= 1'b0;
      cell1_asked  <= 1'b0;
    end else begin
      if (pop) begin
        rd_req_valid <= 1'b1;
      end else if (cell0_have && desc_have && need_cell1 && !cell1_asked) begin
        rd_req_valid <= 1'b1;
      end else if (rd_req_ready) begin
        rd_req_valid <= 1'b0;
      end

      if (pop) begin
        cell1_asked <= 1'b0;
      end else if (cell0_have && desc_have && need_cell1) begin
        cell1_asked <= 1'b1;
      end

      cell0_have <= cell0_have_next;
      cell1_have <= cell1_have_next;
    end
  end

  always @(posedge clk) begin
    if (pop) begin
      rd_req_cell <= head_handle;
    end else if (cell0_have && desc_have && need_cell1 && !cell1_asked) begin
      rd_req_cell <= cell1_index;
    end
  end

  always @(posedge clk) begin
    if (rd_rsp_valid && !cell0_have) begin
      frame_data[0+:CELL_W] <= rd_rsp_data;
      cell1_index <= rd_rsp_next;
    end
    if (rd_rsp_valid && cell0_have) begin
      frame_data[CELL_W+:CELL_W] <= rd_rsp_data;
    end
  end

  // beat selection, bytes past the length read as zero
  assign out_free = ~can_tx_valid | can_tx_ready;
  assign out_accept = can_tx_valid & can_tx_ready;
  assign beat_load = beat_ready[GROUPS] & out_free;
  assign beat_end = {beat, 3'b000} + BEAT_BYTES;
  assign beat_is_last = beat_end >= frame_len;
  assign beat_raw = frame_data[beat*BEAT_W+:BEAT_W];

  // The byte mask of the next beat is registered, so that the length
  // compare stays off the path through the beat select.
  assign len_next = desc_rsp_valid ? desc_rsp_data[DESC_LEN_LSB+:FLEN_W] : frame_len;

  always @(posedge clk) begin
    if (pop) begin
      beat_keep <= keep_mask({BEAT_IDX_W{1'b0}}, len_next);
    end else if (beat_load) begin
      beat_keep <= keep_mask(beat + 1'b1, len_next);
    end else begin
      beat_keep <= keep_mask(beat, len_next);
    end
  end

  genvar g;
  generate
    for (g = 0; g < BEAT_BYTES; g = g + 1) begin : g_mask
      assign beat_data[g*8+:8] = beat_keep[g] ? beat_raw[g*8+:8] : 8'h00;
    end
  endgenerate

  assign frame_dlc = len_to_dlc(frame_len);
  assign frame_ide = frame_prio[PRIO_IDE_BIT];
  assign frame_id = frame_ide ?
      {frame_prio[CAN_PRIO_W-1-:STD_ID_W], frame_prio[0+:EXT_LOW_W]} :
      {{(CAN_ID_W - STD_ID_W) {1'b0}}, frame_prio[CAN_PRIO_W-1-:STD_ID_W]};

  // beat counter and readiness
  assign beats_open_next = pop | (beats_open & ~(beat_load & beat_is_last));
  assign beat_next = pop ? {BEAT_IDX_W{1'b0}} : beat_load ? beat + 1'b1 : beat;
  assign cell_ready_next = beat_next[BEAT_IDX_W-1] ? cell1_have_next : cell0_have_next;
  assign ready_next = beats_open_next & desc_have_next & cell_ready_next &
      ~(err_pending & ~out_free);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open <= 1'b0;
      beats_open <= 1'b0;
      beat <= {BEAT_IDX_W{1'b0}};
      beat_ready <= {(GROUPS + 1) {1'b0}};
    end else begin
      beats_open <= beats_open_next;
      beat <= beat_next;
      beat_ready <= {(GROUPS + 1) {ready_next}};

      if (pop) begin
        frame_open <= 1'b1;
      end else if (done_valid && done_ready) begin
        frame_open <= 1'b0;
      end
    end
  end

  // Free to take the head in the next cycle. This is the next value of
  // ~frame_open, taken from the registers and not from pop, whose load is
  // heavy.
  assign free_next = frame_open ? (done_valid & done_ready) : ~head_valid;

  // output register, led by one error beat after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      can_tx_valid <= 1'b0;
      can_tx_last  <= 1'b0;
      can_tx_error <= 1'b0;
      err_pending  <= 1'b1;
    end else if (out_free) begin
      if (err_pending) begin
        can_tx_valid <= 1'b1;
        can_tx_last  <= 1'b1;
        can_tx_error <= 1'b1;
        err_pending  <= 1'b0;
      end else if (beat_load) begin
        can_tx_valid <= 1'b1;
        can_tx_last  <= beat_is_last;
        can_tx_error <= 1'b0;
      end else begin
        can_tx_valid <= 1'b0;
      end
    end
  end

  assign out_next = {frame_dlc, frame_esi, frame_brs, frame_fdf, frame_ide, frame_id, beat_data};

  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_out
      localparam LOW = g * GROUP_W;
      localparam WIDTH = (OUT_W - LOW < GROUP_W) ? OUT_W - LOW : GROUP_W;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          out_beat[LOW+:WIDTH] <= {WIDTH{1'b0}};
        end else if (beat_ready[g] & out_free) begin
          out_beat[LOW+:WIDTH] <= out_next[LOW+:WIDTH];
        end
      end
    end
  endgenerate

  assign can_tx_data = out_beat[0+:BEAT_W];
  assign can_tx_id   = out_beat[BEAT_W+:CAN_ID_W];
  assign can_tx_ide  = out_beat[BEAT_W+CAN_ID_W];
  assign can_tx_fdf  = out_beat[BEAT_W+CAN_ID_W+1];
  assign can_tx_brs  = out_beat[BEAT_W+CAN_ID_W+2];
  assign can_tx_esi  = out_beat[BEAT_W+CAN_ID_W+3];
  assign can_tx_dlc  = out_beat[BEAT_W+CAN_ID_W+4+:DLC_W];

  // decrement after the last beat
  assign frame_sent = out_accept & can_tx_last & ~can_tx_error;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
      sent_valid <= 1'b0;
    end else begin
      sent_valid <= frame_sent;
      if (frame_sent) begin
        done_valid <= 1'b1;
      end else if (done_ready) begin
        done_valid <= 1'b0;
      end
    end
  end

  // the next pop waits for the decrement, so the handle is still in hand
  assign done_handle = frame_handle;

endmodule
