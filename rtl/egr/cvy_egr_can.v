module cvy_egr_can (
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
    rd_rsp_data,
    rd_rsp_next,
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
    can_tx_dlc
);

  `include "cvy_defs.vh"

  localparam STD_ID_W = 11;
  localparam EXT_LOW_W = 18;

  input clk;
  input rst_n;
  input enq_valid;
  input [ENQ_W-1:0] enq_entry;
  output desc_req_valid;
  input desc_req_ready;
  output [CELL_IDX_W-1:0] desc_req_handle;
  input desc_rsp_valid;
  input [DESC_W-1:0] desc_rsp_data;
  output rd_req_valid;
  input rd_req_ready;
  output [CELL_IDX_W-1:0] rd_req_cell;
  input rd_rsp_valid;
  input [CELL_W-1:0] rd_rsp_data;
  input [CELL_IDX_W-1:0] rd_rsp_next;
  output drop_dec_valid;
  output [CELL_IDX_W-1:0] drop_dec_handle;
  output done_dec_valid;
  output [CELL_IDX_W-1:0] done_dec_handle;
  output reg drop_valid;
  output sent_valid;
  output can_tx_valid;
  input can_tx_ready;
  output [BEAT_W-1:0] can_tx_data;
  output can_tx_last;
  output can_tx_error;
  output [CAN_ID_W-1:0] can_tx_id;
  output can_tx_ide;
  output can_tx_fdf;
  output can_tx_brs;
  output can_tx_esi;
  output [DLC_W-1:0] can_tx_dlc;

  wire [CAN_ID_W-1:0] enq_id;
  wire enq_ide;
  wire [CAN_PRIO_W-1:0] enq_prio;
  wire [CELL_IDX_W-1:0] enq_handle;

  wire pop;
  wire free_next;
  wire head_valid;
  wire [CAN_PRIO_W-1:0] head_prio;
  wire [CELL_IDX_W-1:0] head_handle;
  wire queue_drop_valid;
  wire [CELL_IDX_W-1:0] queue_drop_handle;
  wire done_valid;
  wire done_ready;
  wire [CELL_IDX_W-1:0] done_handle;

  // bus arbitration value
  assign enq_id = enq_entry[ENQ_ID_LSB+:CAN_ID_W];
  assign enq_ide = enq_entry[ENQ_IDE_BIT];
  assign enq_handle = enq_entry[ENQ_HANDLE_LSB+:CELL_IDX_W];
  assign enq_prio = enq_ide ?
      {enq_id[CAN_ID_W-1-:STD_ID_W], 1'b1, enq_id[0+:EXT_LOW_W]} :
      {enq_id[0+:STD_ID_W], 1'b0, {EXT_LOW_W{1'b0}}};

  cvy_egr_can_queue u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(enq_valid),
      .in_prio(enq_prio),
      .in_handle(enq_handle),
      .pop(pop),
      .free_next(free_next),
      .head_valid(head_valid),
      .head_prio(head_prio),
      .head_handle(head_handle),
      .drop_valid(queue_drop_valid),
      .drop_handle(queue_drop_handle)
  );

  cvy_egr_can_tx u_tx (
      .clk(clk),
      .rst_n(rst_n),
      .head_valid(head_valid),
      .head_prio(head_prio),
      .head_handle(head_handle),
      .pop(pop),
      .free_next(free_next),
      .desc_req_valid(desc_req_valid),
      .desc_req_ready(desc_req_ready),
      .desc_req_handle(desc_req_handle),
      .desc_rsp_valid(desc_rsp_valid),
      .desc_rsp_data(desc_rsp_data),
      .rd_req_valid(rd_req_valid),
      .rd_req_ready(rd_req_ready),
      .rd_req_cell(rd_req_cell),
      .rd_rsp_valid(rd_rsp_valid),
      .rd_rsp_data(rd_rsp_data),
      .rd_rsp_next(rd_rsp_next),
      .done_valid(done_valid),
      .done_ready(done_ready),
      .done_handle(done_handle),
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
      .can_tx_dlc(can_tx_dlc)
  );

  cvy_egr_can_dec u_dec (
      .clk(clk),
      .rst_n(rst_n),
      .drop_valid(queue_drop_valid),
      .drop_handle(queue_drop_handle),
      .done_valid(done_valid),
      .done_ready(done_ready),
      .done_handle(done_handle),
      .drop_dec_valid(drop_dec_valid),
      .drop_dec_handle(drop_dec_handle),
      .done_dec_valid(done_dec_valid),
      .done_dec_handle(done_dec_handle)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_valid <= 1'b0;
    end else begin
      drop_valid <= queue_drop_valid;
    end
  end

endmodule
