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
  localparam LANES = CELL_W / BEAT_W;
  localparam HDR_BEATS = HDR_BYTES / 8;
  localparam HDR_BEAT_W = 3;
  localparam GROUP_W = 16;
  localparam GROUPS = BEAT_W / GROUP_W;
  localparam HDR_GROUPS = HDR_W / GROUP_W;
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
  reg [HDR_BEAT_W-1:0] hdr_beat;
  reg [COUNT_W-1:0] left;
  reg [PAD_W-1:0] pad_rem;
  reg idle;
  reg in_ph1;

  // The header and the frame fields load in every idle cycle and are read
  // only after prep_take, which keeps prep_take and advance off their
  // enables. Each copy of the idle flag loads 16 bits or fewer.
  (* keep *) reg [HDR_GROUPS-1:0] hdr_idle;
  (* keep *) reg [1:0] field_idle;

  // ck_data loads on every advance and is read only under ck_valid. Each
  // group of 16 bits takes its advance and its source selects from register
  // copies of its own, decided a cycle ahead from the next state and lane.
  (* keep *) reg [GROUPS-1:0] ck_valid_copy;
  (* keep *) reg [GROUPS*LANES-1:0] lane_sel;
  (* keep *) reg [GROUPS*HDR_BEATS-1:0] hdr_sel;
  (* keep *) reg [GROUPS-1:0] head_sel;
  (* keep *) reg [GROUPS-1:0] tail_sel;
  (* keep *) reg [1:0] shift_sel;
  (* keep *) reg tpid_sel;
  (* keep *) reg tci_sel;
  (* keep *) reg dei_sel;

  // sent length and cost
  reg eth_c1;
  reg [LEN_W:0] eth_sent_c1;
  reg len_valid_c2;
  reg [LEN_W-1:0] len_c2;
  reg wire_valid_c3;
  reg [LEN_W:0] wire_c3;

  reg emit;
  reg [CNT_W-1:0] next_count;
  reg next_last;
  reg [ST_W-1:0] next_state;
  reg pop_cell;
  reg decide;

  // values after an advance
  reg [ST_W-1:0] state_n;
  reg [LANE_W-1:0] lane_n;
  reg first_n;
  reg ins_n;
  reg [VM_W-1:0] vmode_n;
  reg [HDR_BEAT_W-1:0] beat_n;
  reg [LANES-1:0] lane_sel_n;
  reg [HDR_BEATS-1:0] hdr_sel_n;
  reg [GROUPS-1:0] override_n;
  reg patch_n;
  reg insert_first_n;
  reg insert_second_n;
  reg remove_n;

  wire advance;
  wire [GROUPS-1:0] advance_group;
  wire [7:0] tpid_hi;
  wire [7:0] tpid_lo;
  wire has_tag;
  wire [VM_W-1:0] vmode_new;
  wire second_half;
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
  wire [BEAT_W-1:0] tag_data;
  wire end_pad;

  assign advance = !ck_valid || ck_ready;
  assign advance_group = ~ck_valid_copy | {GROUPS{ck_ready}};

  assign tpid_hi = cell_data[12*8+:8];
  assign tpid_lo = cell_data[13*8+:8];
  assign has_tag = ({tpid_hi, tpid_lo} == TPID_CTAG) || ({tpid_hi, tpid_lo} == TPID_STAG);
  assign vmode_new = (vlan_op == VLAN_SET) ? (has_tag ? VM_PATCH : VM_INSERT) :
      (vlan_op == VLAN_REMOVE) ? (has_tag ? VM_REMOVE : VM_PASS) : VM_PASS;
  assign second_half = first_cell && (lane == 2'd1) && ins_second;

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

  // Tag edits in lane 1 of the first cell. A rewritten tag keeps its DEI
  // (bit 52 of the lane), an inserted one has DEI 0.
  assign tag_data = {
    {GROUP_W{tci_sel}} & {vid[7:0], pcp, 1'b0, vid[11:8]},
    {GROUP_W{tpid_sel}} & {TPID_CTAG[7:0], TPID_CTAG[15:8]},
    {GROUP_W{shift_sel[1]}} & cell_data[BEAT_W+48+:GROUP_W],
    {GROUP_W{shift_sel[0]}} & cell_data[BEAT_W+32+:GROUP_W]
  } | {{(BEAT_W - 53) {1'b0}}, dei_sel && cell_data[BEAT_W+52], 52'd0};

  always @* begin
    emit = 1'b0;
    next_count = FULL_CHUNK;
    next_last = 1'b0;
    next_state = state;
    pop_cell = 1'b0;
    decide = 1'b0;
    case (state)
      ST_ETH: begin
        if (cell_valid) begin
          emit = 1'b1;
          next_count = rem_count;
          if (first_cell && (lane == 2'd0)) begin
            decide = 1'b1;
          end
          if (first_cell && (lane == 2'd1)) begin
            if (((vmode == VM_INSERT) && ins_second) || (vmode == VM_REMOVE)) begin
              next_count = HALF_CHUNK;
            end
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
        next_count = hdr_count;
        if (hdr_last) begin
          next_state = ST_PH0;
        end
      end

      ST_PH0: begin
        if (pdu_valid && desc_valid) begin
          emit = 1'b1;
          next_state = ST_PH1;
        end
      end

      ST_PH1: begin
        emit = 1'b1;
        next_count = PDU_TAIL;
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

  // next state and lane
  always @* begin
    state_n = next_state;
    lane_n = lane;
    first_n = first_cell;
    ins_n = ins_second;
    vmode_n = vmode;
    beat_n = hdr_beat;
    case (state)
      ST_IDLE: begin
        if (prep_valid) begin
          state_n = prep_tunnel ? ST_HDR : ST_ETH;
          lane_n = {LANE_W{1'b0}};
          first_n = 1'b1;
          ins_n = 1'b0;
          beat_n = {HDR_BEAT_W{1'b0}};
        end
      end

      ST_ETH: begin
        if (emit) begin
          if (decide) begin
            vmode_n = vmode_new;
          end
          if (first_cell && (lane == 2'd1) && (vmode == VM_INSERT) && !ins_second) begin
            ins_n = 1'b1;
          end else begin
            lane_n = lane + 1'b1;
            if (lane == 2'd3) begin
              first_n = 1'b0;
            end
          end
        end
      end

      ST_HDR: begin
        beat_n = hdr_beat + 1'b1;
      end

      ST_PH1: begin
        lane_n = {LANE_W{1'b0}};
      end

      ST_PDATA: begin
        if (emit) begin
          lane_n = lane + 1'b1;
        end
      end

      default: begin
      end
    endcase
  end

  // data sources after an advance
  always @* begin
    patch_n = 1'b0;
    insert_first_n = 1'b0;
    insert_second_n = 1'b0;
    remove_n = 1'b0;
    if ((state_n == ST_ETH) && first_n && (lane_n == 2'd1)) begin
      patch_n = (vmode_n == VM_PATCH);
      insert_first_n = (vmode_n == VM_INSERT) && !ins_n;
      insert_second_n = (vmode_n == VM_INSERT) && ins_n;
      remove_n = (vmode_n == VM_REMOVE);
    end
    override_n[0] = insert_second_n;
    override_n[1] = insert_second_n;
    override_n[2] = insert_first_n || insert_second_n || remove_n;
    override_n[3] = patch_n || insert_first_n || insert_second_n || remove_n;
    lane_sel_n = {LANES{(state_n == ST_ETH) || (state_n == ST_PDATA)}} &
        ({{(LANES - 1) {1'b0}}, 1'b1} << lane_n);
    hdr_sel_n = {HDR_BEATS{state_n == ST_HDR}} & ({{(HDR_BEATS - 1) {1'b0}}, 1'b1} << beat_n);
  end

  assign prep_take = advance && idle && prep_valid;
  assign cell_pop  = advance && pop_cell;
  assign pdu_pop   = advance && in_ph1;
  assign desc_pop  = advance && in_ph1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      lane <= {LANE_W{1'b0}};
      rem <= {LEN_W{1'b0}};
      first_cell <= 1'b0;
      ins_second <= 1'b0;
      vmode <= VM_PASS;
      hdr_rem <= {HDR_LEN_W{1'b0}};
      hdr_beat <= {HDR_BEAT_W{1'b0}};
      left <= {COUNT_W{1'b0}};
      pad_rem <= {PAD_W{1'b0}};
      idle <= 1'b1;
      hdr_idle <= {HDR_GROUPS{1'b1}};
      field_idle <= 2'b11;
      in_ph1 <= 1'b0;
      ck_valid <= 1'b0;
      ck_count <= {CNT_W{1'b0}};
      ck_last <= 1'b0;
    end else begin
      if (advance) begin
        ck_valid <= emit;
        if (emit) begin
          ck_count <= next_count;
          ck_last  <= next_last;
        end
        state <= state_n;
        lane <= lane_n;
        first_cell <= first_n;
        ins_second <= ins_n;
        vmode <= vmode_n;
        hdr_beat <= beat_n;
        idle <= (state_n == ST_IDLE);
        hdr_idle <= {HDR_GROUPS{state_n == ST_IDLE}};
        field_idle <= {2{state_n == ST_IDLE}};
        in_ph1 <= (state_n == ST_PH1);

        if (prep_take) begin
          hdr_rem <= prep_hdr_len;
          left <= prep_count;
          pad_rem <= prep_tunnel ? prep_pad : {PAD_W{1'b0}};
          rem <= prep_len;
        end

        // Ethernet lanes
        if ((state == ST_ETH) && emit && !second_half) begin
          rem <= rem - {{(LEN_W - CNT_W) {1'b0}}, FULL_CHUNK};
        end

        // tunnel header lanes
        if ((state == ST_HDR) && emit) begin
          hdr_rem <= hdr_rem - {{(HDR_LEN_W - CNT_W) {1'b0}}, FULL_CHUNK};
        end

        // PDU header and data
        if (in_ph1) begin
          left <= left - 1'b1;
          rem  <= {{(LEN_W - PDU_LEN_W) {1'b0}}, pdu_len};
        end
        if ((state == ST_PDATA) && emit) begin
          rem <= rem - {{(LEN_W - CNT_W) {1'b0}}, FULL_CHUNK};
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

  // header and frame fields
  genvar part;
  generate
    for (part = 0; part < HDR_GROUPS; part = part + 1) begin : g_hdr
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hdr[part*GROUP_W+:GROUP_W] <= {GROUP_W{1'b0}};
        end else if (hdr_idle[part]) begin
          hdr[part*GROUP_W+:GROUP_W] <= prep_hdr[part*GROUP_W+:GROUP_W];
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      len <= {LEN_W{1'b0}};
      vlan_op <= {VLAN_OP_W{1'b0}};
      vid <= {VID_W{1'b0}};
      pcp <= {PCP_W{1'b0}};
    end else begin
      if (field_idle[0]) begin
        len <= prep_len;
        vlan_op <= prep_vlan_op;
      end
      if (field_idle[1]) begin
        vid <= prep_vid;
        pcp <= prep_pcp;
      end
    end
  end

  // output data by groups of 16 bits
  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      reg [GROUP_W-1:0] data;
      integer source;

      always @* begin
        data = tag_data[group*GROUP_W+:GROUP_W];
        for (source = 0; source < LANES; source = source + 1) begin
          data = data | ({GROUP_W{lane_sel[group*LANES+source]}} &
              cell_data[source*BEAT_W+group*GROUP_W+:GROUP_W]);
        end
        for (source = 0; source < HDR_BEATS; source = source + 1) begin
          data = data | ({GROUP_W{hdr_sel[group*HDR_BEATS+source]}} &
              hdr[source*BEAT_W+group*GROUP_W+:GROUP_W]);
        end
        data = data | ({GROUP_W{head_sel[group]}} & pdu_head[group*GROUP_W+:GROUP_W]);
        data = data | ({GROUP_W{tail_sel[group]}} & pdu_tail[group*GROUP_W+:GROUP_W]);
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ck_valid_copy[group] <= 1'b0;
          lane_sel[group*LANES+:LANES] <= {LANES{1'b0}};
          hdr_sel[group*HDR_BEATS+:HDR_BEATS] <= {HDR_BEATS{1'b0}};
          head_sel[group] <= 1'b0;
          tail_sel[group] <= 1'b0;
          ck_data[group*GROUP_W+:GROUP_W] <= {GROUP_W{1'b0}};
        end else if (advance_group[group]) begin
          ck_valid_copy[group] <= emit;
          lane_sel[group*LANES+:LANES] <= lane_sel_n & {LANES{!override_n[group]}};
          hdr_sel[group*HDR_BEATS+:HDR_BEATS] <= hdr_sel_n;
          head_sel[group] <= (state_n == ST_PH0);
          tail_sel[group] <= (state_n == ST_PH1);
          ck_data[group*GROUP_W+:GROUP_W] <= data;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_sel <= 2'b00;
      tpid_sel <= 1'b0;
      tci_sel <= 1'b0;
      dei_sel <= 1'b0;
    end else begin
      if (advance_group[0]) begin
        shift_sel[0] <= insert_second_n;
      end
      if (advance_group[1]) begin
        shift_sel[1] <= insert_second_n;
      end
      if (advance_group[2]) begin
        tpid_sel <= insert_first_n;
      end
      if (advance_group[3]) begin
        tci_sel <= patch_n || insert_first_n;
        dei_sel <= patch_n;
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
