module cvy_egr_decmerge (
    clk,
    rst_n,
    req_valid,
    req_ready,
    req_handle,
    out_valid,
    out_ready,
    out_handle,
    out_count
);

  `include "cvy_defs.vh"

  parameter NUM = 20;
  parameter HIST = 8;

  localparam OUT_DEPTH = 4;
  localparam OUT_PTR_W = 2;
  localparam OUT_USED_W = 3;
  localparam [OUT_USED_W-1:0] OUT_FULL = OUT_DEPTH;

  input wire clk;
  input wire rst_n;
  input wire [NUM-1:0] req_valid;
  output wire [NUM-1:0] req_ready;
  input wire [NUM*CELL_IDX_W-1:0] req_handle;
  output wire out_valid;
  input wire out_ready;
  output wire [CELL_IDX_W-1:0] out_handle;
  output wire [PORT_W-1:0] out_count;

  // two entries per requester, so that its ready comes from a flop
  reg [NUM-1:0] head_valid;
  reg [NUM-1:0] head_behind;
  reg [NUM*CELL_IDX_W-1:0] head_handle;
  reg [NUM-1:0] spare_valid;
  reg [NUM-1:0] spare_behind;
  reg [NUM*CELL_IDX_W-1:0] spare_handle;

  // handles issued before, for the age of a new entry
  reg [HIST-1:0] hist_valid;
  reg [HIST*CELL_IDX_W-1:0] hist_handle;

  // round robin per class and the issue stage
  reg [NUM-1:0] behind_upper;
  reg [NUM-1:0] fresh_upper;
  reg issue_valid_s1;
  reg [CELL_IDX_W-1:0] issue_handle_s1;
  reg [NUM-1:0] issue_pop_s1;
  wire [PORT_W-1:0] issue_count_s1;

  // output queue
  reg [OUT_DEPTH*CELL_IDX_W-1:0] out_fifo_handle;
  reg [OUT_DEPTH*PORT_W-1:0] out_fifo_count;
  reg [OUT_PTR_W-1:0] out_wr_ptr;
  reg [OUT_PTR_W-1:0] out_rd_ptr;
  reg [OUT_USED_W-1:0] out_used;

  wire [NUM-1:0] push;
  wire [NUM-1:0] take;
  wire [NUM-1:0] in_behind;
  wire [NUM-1:0] head_issued;
  wire [NUM-1:0] spare_issued;
  wire [NUM*NUM-1:0] same;
  wire [NUM-1:0] behind_req;
  wire [NUM-1:0] class_req0;
  wire [NUM-1:0] class_req1;
  wire [NUM-1:0] class_req2;
  wire [NUM-1:0] class_req3;
  wire [NUM-1:0] first0;
  wire [NUM-1:0] first1;
  wire [NUM-1:0] first2;
  wire [NUM-1:0] first3;
  reg [NUM-1:0] grant;
  reg [NUM-1:0] grant_upper;
  reg [CELL_IDX_W-1:0] grant_handle;
  wire grant_behind;
  wire room;
  wire issue;
  wire [NUM-1:0] pop;
  wire out_pop;
  integer i;
  genvar g;
  genvar h;

  function [NUM-1:0] first_one;
    input [NUM-1:0] bits;
    reg [NUM-1:0] below;
    integer k;
    begin
      below = {NUM{1'b0}};
      for (k = 1; k < NUM; k = k + 1) begin
        below[k] = below[k-1] | bits[k-1];
      end
      first_one = bits & ~below;
    end
  endfunction

  function [PORT_W-1:0] ones;
    input [NUM-1:0] bits;
    integer k;
    begin
      ones = {PORT_W{1'b0}};
      for (k = 0; k < NUM; k = k + 1) begin
        ones = ones + {{(PORT_W - 1) {1'b0}}, bits[k]};
      end
    end
  endfunction

  // A new entry whose handle was issued recently is behind other requesters.
  // An entry that arrives in the cycle its handle is issued misses the
  // history, so stored entries are also compared with the last issue.
  generate
    for (g = 0; g < NUM; g = g + 1) begin : g_age
      wire [HIST-1:0] hit;

      for (h = 0; h < HIST; h = h + 1) begin : g_hist
        assign hit[h] = hist_valid[h] &&
            (req_handle[g*CELL_IDX_W+:CELL_IDX_W] == hist_handle[h*CELL_IDX_W+:CELL_IDX_W]);
      end

      assign in_behind[g] = |hit;
      assign head_issued[g] = issue_valid_s1 &&
          (head_handle[g*CELL_IDX_W+:CELL_IDX_W] == issue_handle_s1);
      assign spare_issued[g] = issue_valid_s1 &&
          (spare_handle[g*CELL_IDX_W+:CELL_IDX_W] == issue_handle_s1);
    end
  endgenerate

  // equal heads, every pair compared beside the arbiter rather than after it
  generate
    for (g = 0; g < NUM; g = g + 1) begin : g_row
      for (h = 0; h < NUM; h = h + 1) begin : g_col
        if (h == g) begin : g_self
          assign same[g*NUM+h] = 1'b1;
        end else if (h > g) begin : g_upper
          assign same[g*NUM+h] = head_handle[g*CELL_IDX_W+:CELL_IDX_W] ==
              head_handle[h*CELL_IDX_W+:CELL_IDX_W];
        end else begin : g_lower
          assign same[g*NUM+h] = same[h*NUM+g];
        end
      end
    end
  endgenerate

  // Heads that are behind go first, so that a requester left behind a stream
  // of multicast drops catches up and is then popped with the others.
  assign behind_req = head_valid & head_behind;
  assign class_req0 = behind_req & behind_upper;
  assign class_req1 = behind_req;
  assign class_req2 = head_valid & fresh_upper;
  assign class_req3 = head_valid;
  assign first0 = first_one(class_req0);
  assign first1 = first_one(class_req1);
  assign first2 = first_one(class_req2);
  assign first3 = first_one(class_req3);

  always @* begin
    if (|class_req0) begin
      grant = first0;
    end else if (|class_req1) begin
      grant = first1;
    end else if (|class_req2) begin
      grant = first2;
    end else begin
      grant = first3;
    end
  end

  always @* begin
    grant_handle = {CELL_IDX_W{1'b0}};
    grant_upper  = {NUM{1'b0}};
    for (i = 0; i < NUM; i = i + 1) begin
      if (grant[i]) begin
        grant_handle = grant_handle | head_handle[i*CELL_IDX_W+:CELL_IDX_W];
      end
      if (i > 0) begin
        grant_upper[i] = grant_upper[i-1] | grant[i-1];
      end
    end
  end

  assign grant_behind = |(grant & head_behind);

  // the issue stage and the output queue hold at most OUT_DEPTH decrements
  assign room = ({1'b0, out_used} + {{OUT_USED_W{1'b0}}, issue_valid_s1}) < {1'b0, OUT_FULL};
  assign issue = room && (|head_valid);

  // every head equal to the winner's leaves with it
  generate
    for (g = 0; g < NUM; g = g + 1) begin : g_pop
      assign pop[g] = room && head_valid[g] && |(grant & same[g*NUM+:NUM]);
    end
  endgenerate

  // requester slots
  assign req_ready = ~spare_valid;
  assign push = req_valid & ~spare_valid;
  assign take = ~head_valid | pop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid   <= {NUM{1'b0}};
      head_behind  <= {NUM{1'b0}};
      spare_valid  <= {NUM{1'b0}};
      spare_behind <= {NUM{1'b0}};
    end else begin
      for (i = 0; i < NUM; i = i + 1) begin
        if (take[i]) begin
          head_valid[i]   <= spare_valid[i] | push[i];
          head_behind[i]  <= spare_valid[i] ? (spare_behind[i] | spare_issued[i]) : in_behind[i];
          spare_valid[i]  <= 1'b0;
          spare_behind[i] <= 1'b0;
        end else begin
          head_behind[i] <= head_behind[i] | head_issued[i];
          if (push[i]) begin
            spare_valid[i]  <= 1'b1;
            spare_behind[i] <= in_behind[i];
          end else begin
            spare_behind[i] <= spare_behind[i] | spare_issued[i];
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < NUM; i = i + 1) begin
      if (take[i]) begin
        if (spare_valid[i]) begin
          head_handle[i*CELL_IDX_W+:CELL_IDX_W] <= spare_handle[i*CELL_IDX_W+:CELL_IDX_W];
        end else if (push[i]) begin
          head_handle[i*CELL_IDX_W+:CELL_IDX_W] <= req_handle[i*CELL_IDX_W+:CELL_IDX_W];
        end
      end else if (push[i]) begin
        spare_handle[i*CELL_IDX_W+:CELL_IDX_W] <= req_handle[i*CELL_IDX_W+:CELL_IDX_W];
      end
    end
  end

  // Only handles issued on time enter the history, so that a catch-up run
  // does not push out the entries it still needs.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      behind_upper <= {NUM{1'b0}};
      fresh_upper <= {NUM{1'b0}};
      issue_valid_s1 <= 1'b0;
      issue_pop_s1 <= {NUM{1'b0}};
      hist_valid <= {HIST{1'b0}};
    end else begin
      issue_valid_s1 <= issue;
      issue_pop_s1   <= pop;
      if (issue && grant_behind) begin
        behind_upper <= grant_upper;
      end
      if (issue && !grant_behind) begin
        fresh_upper <= grant_upper;
        hist_valid  <= {hist_valid[HIST-2:0], 1'b1};
      end
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      issue_handle_s1 <= grant_handle;
    end
    if (issue && !grant_behind) begin
      hist_handle <= {hist_handle[(HIST-1)*CELL_IDX_W-1:0], grant_handle};
    end
  end

  assign issue_count_s1 = ones(issue_pop_s1);

  // output queue
  assign out_pop = out_valid & out_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_wr_ptr <= {OUT_PTR_W{1'b0}};
      out_rd_ptr <= {OUT_PTR_W{1'b0}};
      out_used   <= {OUT_USED_W{1'b0}};
    end else begin
      if (issue_valid_s1) begin
        out_wr_ptr <= out_wr_ptr + 1'b1;
      end
      if (out_pop) begin
        out_rd_ptr <= out_rd_ptr + 1'b1;
      end
      out_used <= out_used + {{(OUT_USED_W - 1) {1'b0}}, issue_valid_s1} -
          {{(OUT_USED_W - 1) {1'b0}}, out_pop};
    end
  end

  always @(posedge clk) begin
    if (issue_valid_s1) begin
      out_fifo_handle[out_wr_ptr*CELL_IDX_W+:CELL_IDX_W] <= issue_handle_s1;
      out_fifo_count[out_wr_ptr*PORT_W+:PORT_W] <= issue_count_s1;
    end
  end

  assign out_valid  = out_used != {OUT_USED_W{1'b0}};
  assign out_handle = out_fifo_handle[out_rd_ptr*CELL_IDX_W+:CELL_IDX_W];
  assign out_count  = out_fifo_count[out_rd_ptr*PORT_W+:PORT_W];

endmodule
