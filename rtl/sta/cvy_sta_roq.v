module cvy_sta_roq (
    clk,
    rst_n,
    init_done,
    key_valid,
    key,
    key_start,
    pdu_valid,
    pdu_handle_valid,
    pdu_handle,
    pdu_len,
    pdu_reason,
    end_valid,
    end_reason,
    end_stamp,
    room,
    lk_pending,
    lk_grant,
    lk_entry,
    lk_key,
    res_valid,
    cmt_ready,
    cmt_grant,
    cmt_entry,
    cmt_end_idx,
    cmt_rd_en,
    cmt_rd_entry,
    cmt_rd_end_idx,
    cmt_handle_valid,
    cmt_handle,
    cmt_len,
    cmt_pdu_reason,
    cmt_end_reason,
    cmt_end_stamp,
    cmt_start,
    walk_ptr,
    waiting,
    retire,
    rewind,
    rewind_entry,
    rewind_end_idx,
    head_ptr,
    head_next
);

  `include "cvy_defs.vh"

  parameter DEPTH = ROQ_ETH_DEPTH;

  // pointers wrap at twice the widest queue, the index is taken modulo DEPTH
  localparam IDX_W = $clog2(DEPTH);
  localparam PTR_W = ROQ_IDX_W + 1;
  localparam [ROQ_IDX_W-1:0] IDX_MASK = {ROQ_IDX_W{1'b1}} >> (ROQ_IDX_W - IDX_W);
  localparam [PTR_W-1:0] ROOM_LIMIT = DEPTH - 2;
  localparam PDU_W = 1 + CELL_IDX_W + LEN_W + REASON_W;
  localparam END_W = REASON_W + STAMP_W;
  localparam START_W = RATE_TIME_W;

  input wire clk;
  input wire rst_n;
  input wire init_done;
  input wire key_valid;
  input wire [KEY_W-1:0] key;
  input wire [START_W-1:0] key_start;
  input wire pdu_valid;
  input wire pdu_handle_valid;
  input wire [CELL_IDX_W-1:0] pdu_handle;
  input wire [LEN_W-1:0] pdu_len;
  input wire [REASON_W-1:0] pdu_reason;
  input wire end_valid;
  input wire [REASON_W-1:0] end_reason;
  input wire [STAMP_W-1:0] end_stamp;
  output reg room;
  output wire lk_pending;
  input wire lk_grant;
  output wire [ROQ_IDX_W-1:0] lk_entry;
  output wire [KEY_W-1:0] lk_key;
  input wire res_valid;
  output reg cmt_ready;
  input wire cmt_grant;
  output wire [ROQ_IDX_W-1:0] cmt_entry;
  output wire [ROQ_IDX_W-1:0] cmt_end_idx;
  input wire cmt_rd_en;
  input wire [ROQ_IDX_W-1:0] cmt_rd_entry;
  input wire [ROQ_IDX_W-1:0] cmt_rd_end_idx;
  output wire cmt_handle_valid;
  output wire [CELL_IDX_W-1:0] cmt_handle;
  output wire [LEN_W-1:0] cmt_len;
  output wire [REASON_W-1:0] cmt_pdu_reason;
  output wire [REASON_W-1:0] cmt_end_reason;
  output wire [STAMP_W-1:0] cmt_end_stamp;
  output wire [START_W-1:0] cmt_start;
  input wire [PTR_W-1:0] walk_ptr;
  input wire [DEPTH-1:0] waiting;
  input wire retire;
  input wire rewind;
  input wire [ROQ_IDX_W-1:0] rewind_entry;
  input wire [ROQ_IDX_W-1:0] rewind_end_idx;
  output wire [PTR_W-1:0] head_ptr;
  output reg [PTR_W-1:0] head_next;

  // queue pointers, one wrap bit above the index
  reg [PTR_W-1:0] wr_ptr;
  reg [PTR_W-1:0] lk_ptr;
  reg [PTR_W-1:0] res_ptr;
  reg [PTR_W-1:0] pdu_ptr;
  reg [PTR_W-1:0] end_ptr;
  reg [PTR_W-1:0] head;
  reg [PTR_W-1:0] retire_ptr;

  // end records, one per end message that closed at least one entry
  reg [ROQ_IDX_W-1:0] end_wr;
  reg [ROQ_IDX_W-1:0] end_rd;
  reg [DEPTH-1:0] last_of_end;
  reg head_last;

  wire [PTR_W-1:0] wr_ptr_key;
  wire [IDX_W-1:0] last_closed;
  wire end_closes;
  wire [PTR_W-1:0] used;
  wire [PTR_W-1:0] res_count;
  wire [PTR_W-1:0] pdu_count;
  wire [PTR_W-1:0] end_count;
  wire [PTR_W-1:0] walk_count;
  wire [IDX_W-1:0] rewind_idx;
  wire [IDX_W-1:0] rewind_back;
  wire [IDX_W-1:0] rewind_end_back;
  wire ready_now;
  wire ready_next;
  wire [IDX_W-1:0] head_idx;
  wire [IDX_W-1:0] head_idx_next;
  wire [PDU_W-1:0] pdu_wdata;
  wire [PDU_W-1:0] pdu_rdata;
  wire [END_W-1:0] end_rdata;
  reg end_wr_en;
  reg [IDX_W-1:0] end_wr_addr;
  reg [END_W-1:0] end_wr_data;
  wire unused_rd_index;

  // message order within a cycle is key, pdu, end
  assign wr_ptr_key  = wr_ptr + {{ROQ_IDX_W{1'b0}}, key_valid};
  assign last_closed = wr_ptr_key[IDX_W-1:0] - 1'b1;
  assign end_closes  = end_valid && (end_ptr != wr_ptr_key);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr  <= {PTR_W{1'b0}};
      pdu_ptr <= {PTR_W{1'b0}};
      end_ptr <= {PTR_W{1'b0}};
      end_wr  <= {ROQ_IDX_W{1'b0}};
    end else begin
      wr_ptr <= wr_ptr_key;
      if (pdu_valid) begin
        pdu_ptr <= pdu_ptr + 1'b1;
      end
      if (end_closes) begin
        end_ptr <= wr_ptr_key;
        end_wr  <= end_wr + 1'b1;
      end
    end
  end

  // last entry of each end record
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_of_end <= {DEPTH{1'b0}};
    end else begin
      if (key_valid) begin
        last_of_end[wr_ptr[IDX_W-1:0]] <= 1'b0;
      end
      if (end_closes) begin
        last_of_end[last_closed] <= 1'b1;
      end
    end
  end

  // Room for one more key per cycle, from registered occupancy. Entries
  // count until their outcome, not their grant, because a replay can send
  // the head back over granted entries.
  assign used = wr_ptr - retire_ptr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room <= 1'b0;
      retire_ptr <= {PTR_W{1'b0}};
    end else begin
      room <= init_done && (used <= ROOM_LIMIT);
      if (retire) begin
        retire_ptr <= retire_ptr + 1'b1;
      end
    end
  end

  // lookup requests in allocation order
  assign lk_pending = (lk_ptr != wr_ptr);
  assign lk_entry   = lk_ptr[ROQ_IDX_W-1:0] & IDX_MASK;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_ptr  <= {PTR_W{1'b0}};
      res_ptr <= {PTR_W{1'b0}};
    end else begin
      if (lk_grant) begin
        lk_ptr <= lk_ptr + 1'b1;
      end
      if (res_valid) begin
        res_ptr <= res_ptr + 1'b1;
      end
    end
  end

  // head readiness one cycle ahead, for this head or the next one
  assign res_count = res_ptr - head;
  assign pdu_count = pdu_ptr - head;
  assign end_count = end_ptr - head;
  assign walk_count = walk_ptr - head;
  assign head_idx = head[IDX_W-1:0];
  assign head_idx_next = head_idx + 1'b1;

  // an entry is also passed by the MAC request walk and has no request open
  assign ready_now = (|res_count) && (|pdu_count) && (|end_count) && (|walk_count) &&
      !waiting[head_idx];
  assign ready_next = (|res_count[PTR_W-1:1]) && (|pdu_count[PTR_W-1:1]) &&
      (|end_count[PTR_W-1:1]) && (|walk_count[PTR_W-1:1]) && !waiting[head_idx_next];

  // replay: back to the replayed entry, which is at most a pipeline behind
  assign rewind_idx = rewind_entry[IDX_W-1:0];
  assign rewind_back = head_idx - rewind_idx;
  assign rewind_end_back = end_rd[IDX_W-1:0] - rewind_end_idx[IDX_W-1:0];

  // the next head is also passed to the predictor's open-entry masks
  always @(*) begin
    if (rewind) begin
      head_next = head - {{(PTR_W - IDX_W) {1'b0}}, rewind_back};
    end else if (cmt_grant) begin
      head_next = head + 1'b1;
    end else begin
      head_next = head;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head <= {PTR_W{1'b0}};
      end_rd <= {ROQ_IDX_W{1'b0}};
      cmt_ready <= 1'b0;
      head_last <= 1'b0;
    end else begin
      head <= head_next;
      if (rewind) begin
        end_rd <= end_rd - {{(ROQ_IDX_W - IDX_W) {1'b0}}, rewind_end_back};
        cmt_ready <= 1'b0;
        head_last <= last_of_end[rewind_idx];
      end else if (cmt_grant) begin
        if (head_last) begin
          end_rd <= end_rd + 1'b1;
        end
        cmt_ready <= ready_next;
        head_last <= last_of_end[head_idx_next];
      end else begin
        cmt_ready <= ready_now;
        head_last <= last_of_end[head_idx];
      end
    end
  end

  assign cmt_entry   = head[ROQ_IDX_W-1:0] & IDX_MASK;
  assign head_ptr    = head;
  assign cmt_end_idx = end_rd & IDX_MASK;

  // entry storage
  cvy_ram_tp #(
      .DEPTH(DEPTH),
      .WIDTH(KEY_W)
  ) u_key_ram (
      .clk(clk),
      .rd_en(lk_grant),
      .rd_addr(lk_ptr[IDX_W-1:0]),
      .rd_data(lk_key),
      .wr_en(key_valid),
      .wr_addr(wr_ptr[IDX_W-1:0]),
      .wr_data(key)
  );

  // read indexes come in at the widest queue's width
  assign unused_rd_index = ^{cmt_rd_entry, cmt_rd_end_idx, rewind_entry, rewind_end_idx};

  assign pdu_wdata = {pdu_handle_valid, pdu_handle, pdu_len, pdu_reason};

  cvy_ram_tp #(
      .DEPTH(DEPTH),
      .WIDTH(PDU_W)
  ) u_pdu_ram (
      .clk(clk),
      .rd_en(cmt_rd_en),
      .rd_addr(cmt_rd_entry[IDX_W-1:0]),
      .rd_data(pdu_rdata),
      .wr_en(pdu_valid),
      .wr_addr(pdu_ptr[IDX_W-1:0]),
      .wr_data(pdu_wdata)
  );

  assign {cmt_handle_valid, cmt_handle, cmt_len, cmt_pdu_reason} = pdu_rdata;

  // End records are written a cycle late to keep the enable decode off the
  // message path. The commit reads a record no earlier than three cycles
  // after its message, through the registered ready.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_wr_en <= 1'b0;
    end else begin
      end_wr_en <= end_closes;
    end
  end

  always @(posedge clk) begin
    end_wr_addr <= end_wr[IDX_W-1:0];
    end_wr_data <= {end_reason, end_stamp};
  end

  cvy_ram_tp #(
      .DEPTH(DEPTH),
      .WIDTH(END_W)
  ) u_end_ram (
      .clk(clk),
      .rd_en(cmt_rd_en),
      .rd_addr(cmt_rd_end_idx[IDX_W-1:0]),
      .rd_data(end_rdata),
      .wr_en(end_wr_en),
      .wr_addr(end_wr_addr),
      .wr_data(end_wr_data)
  );

  assign {cmt_end_reason, cmt_end_stamp} = end_rdata;

  // start time for the rate check, written with the key
  cvy_ram_tp #(
      .DEPTH(DEPTH),
      .WIDTH(START_W)
  ) u_start_ram (
      .clk(clk),
      .rd_en(cmt_rd_en),
      .rd_addr(cmt_rd_entry[IDX_W-1:0]),
      .rd_data(cmt_start),
      .wr_en(key_valid),
      .wr_addr(wr_ptr[IDX_W-1:0]),
      .wr_data(key_start)
  );

endmodule
