module cvy_egr_eth_chunk (
    clk,
    rst_n,
    prep_valid,
    prep_take,
    prep_tunnel,
    prep_len,
    prep_vlan_op,
    prep_vid,
    prep_pcp,
    prep_count,
    prep_hdr,
    prep_hdr_len,
    prep_pad,
    prep_sent_len,
    cell_valid,
    cell_data,
    cell_pop,
    pdu_valid,
    pdu_data,
    pdu_pop,
    desc_valid,
    desc_data,
    desc_pop,
    cost_push,
    cost_data,
    ck_valid,
    ck_ready,
    ck_data,
    ck_count,
    ck_last
);

  `include "cvy_defs.vh"

  parameter PDU_HDR_BYTES = 11;

  localparam COUNT_W = 6;
  localparam PDU_LEN_W = 7;
  localparam PDU_W = CAN_ID_W + 1 + PDU_LEN_W;
  localparam STAMP32_W = 32;
  localparam FLAGS_W = 3;
  localparam DESC_FIFO_W = STAMP32_W + FLAGS_W + BUS_W;
  localparam HDR_BYTES = 48;
  localparam HDR_W = HDR_BYTES * 8;
  localparam HDR_LEN_W = 6;
  localparam PAD_W = 6;
  localparam CNT_W = 4;
  localparam COST_W = 16;
  localparam LANE_W = 2;
  localparam [CNT_W-1:0] FULL_CHUNK = 4'd8;
  localparam [CNT_W-1:0] HALF_CHUNK = 4'd4;
  localparam [CNT_W-1:0] PDU_TAIL = PDU_HDR_BYTES - 8;
  localparam [LEN_W-1:0] MIN_LEN = MIN_FRAME;
  localparam [LEN_W-1:0] WIRE_EXTRA = 24;
  localparam [LEN_W-1:0] TAG_BYTES = 4;
  localparam [15:0] TPID_CTAG = 16'h8100;
  localparam [15:0] TPID_STAG = 16'h88a8;

  localparam ST_W = 3;
  localparam [ST_W-1:0] ST_IDLE = 3'd0;
  localparam [ST_W-1:0] ST_ETH = 3'd1;
  localparam [ST_W-1:0] ST_HDR = 3'd2;
  localparam [ST_W-1:0] ST_PH0 = 3'd3;
  localparam [ST_W-1:0] ST_PH1 = 3'd4;
  localparam [ST_W-1:0] ST_PDATA = 3'd5;
  localparam [ST_W-1:0] ST_PAD = 3'd6;

  // outer tag handling of an Ethernet frame
  localparam VM_W = 2;
  localparam [VM_W-1:0] VM_PASS = 2'd0;
  localparam [VM_W-1:0] VM_PATCH = 2'd1;
  localparam [VM_W-1:0] VM_INSERT = 2'd2;
  localparam [VM_W-1:0] VM_REMOVE = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire prep_valid;
  output wire prep_take;
  input wire prep_tunnel;
  input wire [LEN_W-1:0] prep_len;
  input wire [VLAN_OP_W-1:0] prep_vlan_op;
  input wire [VID_W-1:0] prep_vid;
  input wire [PCP_W-1:0] prep_pcp;
  input wire [COUNT_W-1:0] prep_count;
  input wire [HDR_W-1:0] prep_hdr;
  input wire [HDR_LEN_W-1:0] prep_hdr_len;
  input wire [PAD_W-1:0] prep_pad;
  input wire [LEN_W-1:0] prep_sent_len;
  input wire cell_valid;
  input wire [CELL_W-1:0] cell_data;
  output wire cell_pop;
  input wire pdu_valid;
  input wire [PDU_W-1:0] pdu_data;
  output wire pdu_pop;
  input wire desc_valid;
  input wire [DESC_FIFO_W-1:0] desc_data;
  output wire desc_pop;
  output reg cost_push;
  output reg [COST_W-1:0] cost_data;
  output reg ck_valid;
  input wire ck_ready;
  output reg [BEAT_W-1:0] ck_data;
  output reg [CNT_W-1:0] ck_count;
  output reg ck_last;

  reg [ST_W-1:0] state;
  reg [LANE_W-1:0] lane;
  reg [LEN_W-1:0] rem;
  reg first_cell;
  reg ins_second;
  reg [VM_W-1:0] vmode;
  reg [LEN_W-1:0] len;
  reg [VLAN_OP_W-1:0] vlan_op;
  reg [VID_W-1:0] vid;
  reg [PCP_W-1:0] pcp;
  reg [HDR_W-1:0] hdr;
  reg [HDR_LEN_W-1:0] hdr_rem;
  reg [COUNT_W-1:0] left;
  reg [PAD_W-1:0] pad_rem;

  // sent length and cost
  reg eth_c1;
  reg [LEN_W:0] eth_sent_c1;
  reg len_valid_c2;
  reg [LEN_W-1:0] len_c2;
  reg wire_valid_c3;
  reg [LEN_W:0] wire_c3;

  reg emit;
  reg [BEAT_W-1:0] next_data;
  reg [CNT_W-1:0] next_count;
  reg next_last;
  reg [ST_W-1:0] next_state;
  reg pop_cell;
  reg pop_pdu;
  reg decide;

  wire advance;
  wire [BEAT_W-1:0] lane_data;
  wire [7:0] tpid_hi;
  wire [7:0] tpid_lo;
  wire has_tag;
  wire [VM_W-1:0] vmode_new;
  wire [7:0] tci_hi;
  wire [7:0] tci_ins_hi;
  wire [7:0] tci_lo;
  wire rem_last;
  wire [CNT_W-1:0] rem_count;
  wire hdr_last;
  wire [CNT_W-1:0] hdr_count;
  wire pad_last;
  wire [CNT_W-1:0] pad_count;
  wire [CAN_ID_W-1:0] pdu_id;
  wire pdu_ide;
  wire [PDU_LEN_W-1:0] pdu_len;
  wire [BUS_W-1:0] desc_bus;
  wire [FLAGS_W-1:0] desc_flags;
  wire [STAMP32_W-1:0] desc_stamp;
  wire [31:0] id_word;
  wire [BEAT_W-1:0] pdu_head;
  wire [BEAT_W-1:0] pdu_tail;
  wire end_pad;

  assign advance = !ck_valid || ck_ready;

  assign lane_data = cell_data[lane*BEAT_W+:BEAT_W];
  assign tpid_hi = cell_data[12*8+:8];
  assign tpid_lo = cell_data[13*8+:8];
  assign has_tag = ({tpid_hi, tpid_lo} == TPID_CTAG) || ({tpid_hi, tpid_lo} == TPID_STAG);
  assign vmode_new = (vlan_op == VLAN_SET) ? (has_tag ? VM_PATCH : VM_INSERT) :
      (vlan_op == VLAN_REMOVE) ? (has_tag ? VM_REMOVE : VM_PASS) : VM_PASS;
  // a rewritten tag keeps its DEI, an inserted one has DEI 0
  assign tci_hi = {pcp, lane_data[6*8+4], vid[11:8]};
  assign tci_ins_hi = {pcp, 1'b0, vid[11:8]};
  assign tci_lo = vid[7:0];

  assign rem_last = (rem <= {{(LEN_W - CNT_W) {1'b0}}, FULL_CHUNK});
  assign rem_count = rem_last ? rem[CNT_W-1:0] : FULL_CHUNK;
  assign hdr_last = (hdr_rem <= {{(HDR_LEN_W - CNT_W) {1'b0}}, FULL_CHUNK});
  assign hdr_count = hdr_last ? hdr_rem[CNT_W-1:0] : FULL_CHUNK;
  assign pad_last = (pad_rem <= {{(PAD_W - CNT_W) {1'b0}}, FULL_CHUNK});
  assign pad_count = pad_last ? pad_rem[CNT_W-1:0] : FULL_CHUNK;
  assign end_pad = (pad_rem != {PAD_W{1'b0}});

  // per-PDU header, big-endian fields
  assign pdu_len = pdu_data[0+:PDU_LEN_W];
  assign pdu_ide = pdu_data[PDU_LEN_W];
  assign pdu_id = pdu_data[PDU_LEN_W+1+:CAN_ID_W];
  assign desc_bus = desc_data[0+:BUS_W];
  assign desc_flags = desc_data[BUS_W+:FLAGS_W];
  assign desc_stamp = desc_data[BUS_W+FLAGS_W+:STAMP32_W];
  assign id_word = {pdu_ide, 2'b00, pdu_id};
  assign pdu_head = {
    desc_stamp[31:24],
    1'b0,
    pdu_len,
    5'b00000,
    desc_flags,
    id_word[7:0],
    id_word[15:8],
    id_word[23:16],
    id_word[31:24],
    {(8 - BUS_W) {1'b0}},
    desc_bus
  };
  assign pdu_tail = {40'd0, desc_stamp[7:0], desc_stamp[15:8], desc_stamp[23:16]};

  always @* begin
    emit = 1'b0;
    next_data = {BEAT_W{1'b0}};
    next_count = FULL_CHUNK;
    next_last = 1'b0;
    next_state = state;
    pop_cell = 1'b0;
    pop_pdu = 1'b0;
    decide = 1'b0;
    case (state)
      ST_ETH: begin
        if (cell_valid) begin
          emit = 1'b1;
          next_data = lane_data;
          next_count = rem_count;
          if (first_cell && (lane == 2'd0)) begin
            decide = 1'b1;
          end
          if (first_cell && (lane == 2'd1)) begin
            case (vmode)
              VM_PATCH: next_data = {tci_lo, tci_hi, lane_data[47:0]};
              VM_INSERT: begin
                if (ins_second) begin
                  next_data  = {32'd0, lane_data[63:32]};
                  next_count = HALF_CHUNK;
                end else begin
                  next_data = {
                    tci_lo, tci_ins_hi, TPID_CTAG[7:0], TPID_CTAG[15:8], lane_data[31:0]
                  };
                end
              end
              VM_REMOVE: begin
                next_data  = {32'd0, lane_data[31:0]};
                next_count = HALF_CHUNK;
              end
              default:  next_data = lane_data;
            endcase
          end else if (rem_last) begin
            pop_cell   = 1'b1;
            next_last  = !end_pad;
            next_state = end_pad ? ST_PAD : ST_IDLE;
          end
          if ((lane == 2'd3) && !(first_cell && (lane == 2'd1))) begin
            pop_cell = 1'b1;
          end
        end
      end

      ST_HDR: begin
        emit = 1'b1;
        next_data = hdr[BEAT_W-1:0];
        next_count = hdr_count;
        if (hdr_last) begin
          next_state = ST_PH0;
        end
      end

      ST_PH0: begin
        if (pdu_valid && desc_valid) begin
          emit = 1'b1;
          next_data = pdu_head;
          next_state = ST_PH1;
        end
      end

      ST_PH1: begin
        emit = 1'b1;
        next_data = pdu_tail;
        next_count = PDU_TAIL;
        pop_pdu = 1'b1;
        if (pdu_len != {PDU_LEN_W{1'b0}}) begin
          next_state = ST_PDATA;
        end else if (left != {{(COUNT_W - 1) {1'b0}}, 1'b1}) begin
          next_state = ST_PH0;
        end else begin
          next_last  = !end_pad;
          next_state = end_pad ? ST_PAD : ST_IDLE;
        end
      end

      ST_PDATA: begin
        if (cell_valid) begin
          emit = 1'b1;
          next_data = lane_data;
          next_count = rem_count;
          if (rem_last) begin
            pop_cell = 1'b1;
            if (left != {COUNT_W{1'b0}}) begin
              next_state = ST_PH0;
            end else begin
              next_last  = !end_pad;
              next_state = end_pad ? ST_PAD : ST_IDLE;
            end
          end else if (lane == 2'd3) begin
            pop_cell = 1'b1;
          end
        end
      end

      ST_PAD: begin
        emit = 1'b1;
        next_count = pad_count;
        if (pad_last) begin
          next_last  = 1'b1;
          next_state = ST_IDLE;
        end
      end

      default: begin
        emit = 1'b0;
      end
    endcase
  end

  assign prep_take = advance && (state == ST_IDLE) && prep_valid;
  assign cell_pop  = advance && pop_cell;
  assign pdu_pop   = advance && pop_pdu;
  assign desc_pop  = advance && pop_pdu;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      lane <= {LANE_W{1'b0}};
      rem <= {LEN_W{1'b0}};
      first_cell <= 1'b0;
      ins_second <= 1'b0;
      vmode <= VM_PASS;
      len <= {LEN_W{1'b0}};
      vlan_op <= {VLAN_OP_W{1'b0}};
      vid <= {VID_W{1'b0}};
      pcp <= {PCP_W{1'b0}};
      hdr <= {HDR_W{1'b0}};
      hdr_rem <= {HDR_LEN_W{1'b0}};
      left <= {COUNT_W{1'b0}};
      pad_rem <= {PAD_W{1'b0}};
      ck_valid <= 1'b0;
      ck_data <= {BEAT_W{1'b0}};
      ck_count <= {CNT_W{1'b0}};
      ck_last <= 1'b0;
    end else begin
      if (advance) begin
        ck_valid <= emit;
        if (emit) begin
          ck_data  <= next_data;
          ck_count <= next_count;
          ck_last  <= next_last;
        end
        state <= next_state;

        if (prep_take) begin
          len <= prep_len;
          vlan_op <= prep_vlan_op;
          vid <= prep_vid;
          pcp <= prep_pcp;
          hdr <= prep_hdr;
          hdr_rem <= prep_hdr_len;
          left <= prep_count;
          pad_rem <= prep_tunnel ? prep_pad : {PAD_W{1'b0}};
          rem <= prep_len;
          lane <= {LANE_W{1'b0}};
          first_cell <= 1'b1;
          ins_second <= 1'b0;
          state <= prep_tunnel ? ST_HDR : ST_ETH;
        end

        // Ethernet lanes
        if ((state == ST_ETH) && emit) begin
          if (decide) begin
            vmode <= vmode_new;
          end
          if (first_cell && (lane == 2'd1) && (vmode == VM_INSERT) && !ins_second) begin
            ins_second <= 1'b1;
            rem <= rem - {{(LEN_W - CNT_W) {1'b0}}, FULL_CHUNK};
          end else begin
            lane <= lane + 1'b1;
            if (!(first_cell && (lane == 2'd1) && ins_second)) begin
              rem <= rem - {{(LEN_W - CNT_W) {1'b0}}, FULL_CHUNK};
            end
            if (lane == 2'd3) begin
              first_cell <= 1'b0;
            end
          end
        end

        // tunnel header lanes
        if ((state == ST_HDR) && emit) begin
          hdr <= {{BEAT_W{1'b0}}, hdr[HDR_W-1:BEAT_W]};
          hdr_rem <= hdr_rem - {{(HDR_LEN_W - CNT_W) {1'b0}}, FULL_CHUNK};
        end

        // PDU header and data
        if (state == ST_PH1) begin
          left <= left - 1'b1;
          rem  <= {{(LEN_W - PDU_LEN_W) {1'b0}}, pdu_len};
          lane <= {LANE_W{1'b0}};
        end
        if ((state == ST_PDATA) && emit) begin
          lane <= lane + 1'b1;
          rem  <= rem - {{(LEN_W - CNT_W) {1'b0}}, FULL_CHUNK};
        end

        if ((state == ST_PAD) && emit) begin
          pad_rem <= pad_rem - {{(PAD_W - CNT_W) {1'b0}}, FULL_CHUNK};
        end
      end

      // padding of a shortened Ethernet frame, known a cycle after the decision
      if (eth_c1) begin
        if (eth_sent_c1 < {1'b0, MIN_LEN}) begin
          pad_rem <= MIN_LEN[PAD_W-1:0] - eth_sent_c1[PAD_W-1:0];
        end else begin
          pad_rem <= {PAD_W{1'b0}};
        end
      end
    end
  end

  // cost pipeline: sent length, wire length, credit units
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eth_c1 <= 1'b0;
      eth_sent_c1 <= {(LEN_W + 1) {1'b0}};
      len_valid_c2 <= 1'b0;
      len_c2 <= {LEN_W{1'b0}};
      wire_valid_c3 <= 1'b0;
      wire_c3 <= {(LEN_W + 1) {1'b0}};
      cost_push <= 1'b0;
      cost_data <= {COST_W{1'b0}};
    end else begin
      // The sent length loads every cycle and is read only under eth_c1. This
      // keeps advance and the decision off its enable.
      eth_c1 <= advance && decide;
      case (vmode_new)
        VM_INSERT: eth_sent_c1 <= {1'b0, len} + {1'b0, TAG_BYTES};
        VM_REMOVE: eth_sent_c1 <= {1'b0, len} - {1'b0, TAG_BYTES};
        default:   eth_sent_c1 <= {1'b0, len};
      endcase

      len_valid_c2 <= eth_c1 || (prep_take && prep_tunnel);
      if (eth_c1) begin
        len_c2 <= (eth_sent_c1 < {1'b0, MIN_LEN}) ? MIN_LEN : eth_sent_c1[LEN_W-1:0];
      end else begin
        len_c2 <= prep_sent_len;
      end

      wire_valid_c3 <= len_valid_c2;
      wire_c3 <= {1'b0, len_c2} + {1'b0, WIRE_EXTRA};

      cost_push <= wire_valid_c3;
      cost_data <= {wire_c3[COST_W-5:0], 4'd0} + {1'b0, wire_c3[COST_W-5:0], 3'd0};
    end
  end

endmodule
