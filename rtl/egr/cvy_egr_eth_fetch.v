module cvy_egr_eth_fetch (
    clk,
    rst_n,
    job_valid,
    job_ready,
    job_tunnel,
    job_handle,
    job_len,
    job_vlan_op,
    job_vid,
    job_pcp,
    tf_valid,
    tf_pop,
    tf_data,
    ring_rd_en,
    ring_rd_addr,
    ring_rd_data,
    ring_rd_ptr,
    rd_req_valid,
    rd_req_ready,
    rd_req_cell,
    rd_rsp_valid,
    rd_rsp_next,
    desc_req_valid,
    desc_req_ready,
    desc_req_handle,
    cell_pop,
    desc_pop,
    frame_push,
    frame_data,
    frame_full,
    pdu_push,
    pdu_data,
    pdu_full,
    hnd_push,
    hnd_data,
    hnd_full,
    ndec_push,
    ndec_data,
    ndec_full,
    walk_valid,
    walk_ready,
    walk_handle
);

  `include "cvy_defs.vh"

  parameter RING_DEPTH = 512;
  parameter CELL_DEPTH = 8;
  parameter DESC_DEPTH = 16;

  localparam RING_W = $clog2(RING_DEPTH);
  localparam PDU_LEN_W = 7;
  localparam COUNT_W = 6;
  localparam RING_DATA_W = CELL_IDX_W + PDU_LEN_W + 1 + CAN_ID_W;
  localparam TF_W = RING_W + COUNT_W + LEN_W + 1;
  localparam FRAME_W = 1 + PCP_W + VID_W + VLAN_OP_W + LEN_W;
  localparam PDU_W = CAN_ID_W + 1 + PDU_LEN_W;
  localparam CELL_RES_W = $clog2(CELL_DEPTH) + 1;
  localparam DESC_RES_W = $clog2(DESC_DEPTH) + 1;
  localparam [CELL_RES_W-1:0] CELL_LIMIT = CELL_DEPTH;
  localparam [DESC_RES_W-1:0] DESC_LIMIT = DESC_DEPTH;
  localparam [PDU_LEN_W-1:0] CELL_BYTES_LEN = CELL_BYTES;
  localparam [NCELL_W-1:0] NCELL_ONE = 1;
  localparam [LEN_W:0] CELL_ROUND = CELL_BYTES - 1;
  localparam [NCELL_W-1:0] NCELL_TWO = 2;

  localparam ST_W = 4;
  localparam [ST_W-1:0] ST_IDLE = 4'd0;
  localparam [ST_W-1:0] ST_CELL = 4'd1;
  localparam [ST_W-1:0] ST_NEXT = 4'd2;
  localparam [ST_W-1:0] ST_PDU_RD = 4'd3;
  localparam [ST_W-1:0] ST_PDU_CAP = 4'd4;
  localparam [ST_W-1:0] ST_PDU_ISSUE = 4'd5;
  localparam [ST_W-1:0] ST_WALK_RD = 4'd6;
  localparam [ST_W-1:0] ST_WALK_CAP = 4'd7;
  localparam [ST_W-1:0] ST_WALK_OUT = 4'd8;

  input wire clk;
  input wire rst_n;
  input wire job_valid;
  output wire job_ready;
  input wire job_tunnel;
  input wire [CELL_IDX_W-1:0] job_handle;
  input wire [LEN_W-1:0] job_len;
  input wire [VLAN_OP_W-1:0] job_vlan_op;
  input wire [VID_W-1:0] job_vid;
  input wire [PCP_W-1:0] job_pcp;
  input wire tf_valid;
  output wire tf_pop;
  input wire [TF_W-1:0] tf_data;
  output wire ring_rd_en;
  output wire [RING_W-1:0] ring_rd_addr;
  input wire [RING_DATA_W-1:0] ring_rd_data;
  output wire [RING_W:0] ring_rd_ptr;
  output wire rd_req_valid;
  input wire rd_req_ready;
  output wire [CELL_IDX_W-1:0] rd_req_cell;
  input wire rd_rsp_valid;
  input wire [CELL_IDX_W-1:0] rd_rsp_next;
  output reg desc_req_valid;
  input wire desc_req_ready;
  output reg [CELL_IDX_W-1:0] desc_req_handle;
  input wire cell_pop;
  input wire desc_pop;
  output wire frame_push;
  output wire [FRAME_W-1:0] frame_data;
  input wire frame_full;
  output wire pdu_push;
  output wire [PDU_W-1:0] pdu_data;
  input wire pdu_full;
  output wire hnd_push;
  output wire [CELL_IDX_W-1:0] hnd_data;
  input wire hnd_full;
  output wire ndec_push;
  output wire [COUNT_W-1:0] ndec_data;
  input wire ndec_full;
  output wire walk_valid;
  input wire walk_ready;
  output wire [CELL_IDX_W-1:0] walk_handle;

  reg [ST_W-1:0] state;
  reg idle;
  reg [CELL_IDX_W-1:0] cur;
  reg [NCELL_W-1:0] ncell;
  reg in_tunnel;
  reg [COUNT_W-1:0] left;
  reg [RING_W:0] ring_ptr;
  reg [RING_DATA_W-1:0] rec;
  reg [CELL_RES_W-1:0] cell_res;
  reg [CELL_RES_W-1:0] cell_out;
  reg [DESC_RES_W-1:0] desc_res;
  reg desc_room;
  reg issue_state;

  wire tf_dropped;
  wire [COUNT_W-1:0] tf_count;
  wire [LEN_W-1:0] tf_payload;
  wire [CELL_IDX_W-1:0] rec_handle;
  wire [PDU_LEN_W-1:0] rec_len;
  wire rec_ide;
  wire [CAN_ID_W-1:0] rec_id;
  wire [LEN_W:0] eth_len_up;
  wire unused_len_bits;
  wire start_walk;
  wire start_eth;
  wire start_tunnel;
  wire pdu_issue;
  wire cell_issue;
  wire rd_hs;
  wire walk_hs;
  wire chain_done;
  wire [DESC_RES_W-1:0] desc_res_up;
  wire [DESC_RES_W-1:0] desc_res_down;

  assign tf_dropped = tf_data[TF_W-1];
  assign tf_payload = tf_data[RING_W+COUNT_W+:LEN_W];
  assign tf_count = tf_data[RING_W+:COUNT_W];

  assign rec_handle = rec[0+:CELL_IDX_W];
  assign rec_len = rec[CELL_IDX_W+:PDU_LEN_W];
  assign rec_ide = rec[CELL_IDX_W+PDU_LEN_W];
  assign rec_id = rec[CELL_IDX_W+PDU_LEN_W+1+:CAN_ID_W];

  assign eth_len_up = {1'b0, job_len} + CELL_ROUND;
  assign unused_len_bits = ^{eth_len_up[LEN_W], eth_len_up[4:0]};

  // Frame starts: dropped tunnel frames are drained first. The idle state is
  // kept as a flag of its own because it gates the tunnel-frame pop.
  assign start_walk = idle && tf_valid && tf_dropped;
  assign start_eth = idle && !start_walk && job_valid && !job_tunnel &&
      !frame_full && !ndec_full && !hnd_full;
  assign start_tunnel = idle && !start_walk && job_valid && job_tunnel &&
      tf_valid && !frame_full && !ndec_full;

  assign job_ready = start_eth || start_tunnel;
  assign tf_pop = start_walk || start_tunnel;

  assign frame_push = start_eth || start_tunnel;
  assign frame_data = start_tunnel ?
      {1'b1, {PCP_W{1'b0}}, {(VID_W - COUNT_W) {1'b0}}, tf_count, {VLAN_OP_W{1'b0}}, tf_payload} :
      {1'b0, job_pcp, job_vid, job_vlan_op, job_len};
  assign ndec_push = start_eth || start_tunnel;
  assign ndec_data = start_tunnel ? tf_count : {{(COUNT_W - 1) {1'b0}}, 1'b1};

  // ring records
  assign ring_rd_en = (state == ST_PDU_RD) || (state == ST_WALK_RD);
  assign ring_rd_addr = ring_ptr[RING_W-1:0];
  assign ring_rd_ptr = ring_ptr;

  // Per PDU: descriptor request, header entry and handle. The request waits
  // in a register of its own for the shared arbiter, so the grant reaches
  // only that register. The next PDU is issued once the register is free,
  // which costs no cycle because a PDU spends at least three in the fetch.
  assign pdu_issue = issue_state && !pdu_full && !hnd_full && desc_room && !desc_req_valid;
  assign pdu_push = pdu_issue;
  assign pdu_data = {rec_id, rec_ide, rec_len};
  assign hnd_push = pdu_issue || start_eth;
  assign hnd_data = start_eth ? job_handle : rec_handle;

  assign desc_res_up = desc_pop ? desc_res : desc_res + 1'b1;
  assign desc_res_down = desc_pop ? desc_res - 1'b1 : desc_res;

  // cell chain
  assign cell_issue = (state == ST_CELL) && (cell_res != CELL_LIMIT);
  assign rd_req_valid = cell_issue;
  assign rd_req_cell = cur;
  assign rd_hs = rd_req_valid && rd_req_ready;
  assign chain_done = rd_hs && (ncell == {{(NCELL_W - 1) {1'b0}}, 1'b1});

  // dropped tunnel PDUs
  assign walk_valid = (state == ST_WALK_OUT);
  assign walk_handle = rec_handle;
  assign walk_hs = walk_valid && walk_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      idle <= 1'b1;
      cur <= {CELL_IDX_W{1'b0}};
      ncell <= {NCELL_W{1'b0}};
      in_tunnel <= 1'b0;
      left <= {COUNT_W{1'b0}};
      ring_ptr <= {(RING_W + 1) {1'b0}};
      rec <= {RING_DATA_W{1'b0}};
      cell_res <= {CELL_RES_W{1'b0}};
      cell_out <= {CELL_RES_W{1'b0}};
      desc_res <= {DESC_RES_W{1'b0}};
      desc_room <= 1'b1;
      issue_state <= 1'b0;
      desc_req_valid <= 1'b0;
      desc_req_handle <= {CELL_IDX_W{1'b0}};
    end else begin
      cell_res <= cell_res + {{(CELL_RES_W - 1) {1'b0}}, rd_hs} -
          {{(CELL_RES_W - 1) {1'b0}}, cell_pop};
      cell_out <= cell_out + {{(CELL_RES_W - 1) {1'b0}}, rd_hs} -
          {{(CELL_RES_W - 1) {1'b0}}, rd_rsp_valid};
      desc_res <= pdu_issue ? desc_res_up : desc_res_down;
      desc_room <= pdu_issue ? (desc_res_up != DESC_LIMIT) : (desc_res_down != DESC_LIMIT);
      issue_state <= (state == ST_PDU_CAP) || (issue_state && !pdu_issue);

      desc_req_valid <= pdu_issue || (desc_req_valid && !desc_req_ready);
      if (pdu_issue) begin
        desc_req_handle <= rec_handle;
      end

      case (state)
        ST_IDLE: begin
          if (start_walk) begin
            left  <= tf_count;
            state <= ST_WALK_RD;
            idle  <= 1'b0;
          end else if (start_eth) begin
            cur <= job_handle;
            ncell <= eth_len_up[5+:NCELL_W];
            in_tunnel <= 1'b0;
            state <= ST_CELL;
            idle <= 1'b0;
          end else if (start_tunnel) begin
            left <= tf_count;
            in_tunnel <= 1'b1;
            state <= ST_PDU_RD;
            idle <= 1'b0;
          end
        end

        ST_PDU_RD: begin
          state <= ST_PDU_CAP;
        end

        ST_PDU_CAP: begin
          rec <= ring_rd_data;
          ring_ptr <= ring_ptr + 1'b1;
          state <= ST_PDU_ISSUE;
        end

        ST_PDU_ISSUE: begin
          if (pdu_issue) begin
            left  <= left - 1'b1;
            cur   <= rec_handle;
            ncell <= (rec_len > CELL_BYTES_LEN) ? NCELL_TWO : NCELL_ONE;
            if (rec_len != {PDU_LEN_W{1'b0}}) begin
              state <= ST_CELL;
            end else if (left == {{(COUNT_W - 1) {1'b0}}, 1'b1}) begin
              state <= ST_IDLE;
              idle  <= 1'b1;
            end else begin
              state <= ST_PDU_RD;
            end
          end
        end

        ST_CELL: begin
          if (rd_hs) begin
            ncell <= ncell - 1'b1;
            if (!chain_done) begin
              state <= ST_NEXT;
            end else if (in_tunnel && (left != {COUNT_W{1'b0}})) begin
              state <= ST_PDU_RD;
            end else begin
              state <= ST_IDLE;
              idle  <= 1'b1;
            end
          end
        end

        ST_NEXT: begin
          // the response to the last request carries the link
          if (rd_rsp_valid && (cell_out == {{(CELL_RES_W - 1) {1'b0}}, 1'b1})) begin
            cur   <= rd_rsp_next;
            state <= ST_CELL;
          end
        end

        ST_WALK_RD: begin
          state <= ST_WALK_CAP;
        end

        ST_WALK_CAP: begin
          rec <= ring_rd_data;
          ring_ptr <= ring_ptr + 1'b1;
          state <= ST_WALK_OUT;
        end

        ST_WALK_OUT: begin
          if (walk_hs) begin
            left <= left - 1'b1;
            if (left == {{(COUNT_W - 1) {1'b0}}, 1'b1}) begin
              state <= ST_IDLE;
              idle  <= 1'b1;
            end else begin
              state <= ST_WALK_RD;
            end
          end
        end

        default: begin
          state <= ST_IDLE;
          idle  <= 1'b1;
        end
      endcase
    end
  end

endmodule
