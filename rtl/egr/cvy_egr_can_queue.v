module cvy_egr_can_queue (
    clk,
    rst_n,
    in_valid,
    in_prio,
    in_handle,
    pop,
    head_valid,
    head_prio,
    head_handle,
    drop_valid,
    drop_handle
);

  `include "cvy_defs.vh"

  localparam ENTRY_BITS = CAN_PRIO_W + CELL_IDX_W;

  input clk;
  input rst_n;
  input in_valid;
  input [CAN_PRIO_W-1:0] in_prio;
  input [CELL_IDX_W-1:0] in_handle;
  input pop;
  output head_valid;
  output [CAN_PRIO_W-1:0] head_prio;
  output [CELL_IDX_W-1:0] head_handle;
  output drop_valid;
  output [CELL_IDX_W-1:0] drop_handle;

  // entry 0 is the head, valid bits fill from entry 0 upwards
  reg [CANQ_DEPTH-1:0] q_valid;
  reg [CANQ_DEPTH*CAN_PRIO_W-1:0] q_prio;
  reg [CANQ_DEPTH*CELL_IDX_W-1:0] q_handle;

  reg in_valid_s1;
  reg [CAN_PRIO_W-1:0] in_prio_s1;
  reg [CELL_IDX_W-1:0] in_handle_s1;

  reg in_valid_s2;
  reg [CAN_PRIO_W-1:0] in_prio_s2;
  reg [CELL_IDX_W-1:0] in_handle_s2;
  reg [CANQ_DEPTH-1:0] le_s2;

  wire [CANQ_DEPTH-1:0] le_s1;
  reg [CANQ_DEPTH-1:0] le_adj_s1;
  wire ins_s2;
  wire after_s2_s1;
  wire inc_s1;
  wire dec_s1;

  // input register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_s1 <= 1'b0;
    end else begin
      in_valid_s1 <= in_valid;
    end
  end

  always @(posedge clk) begin
    in_prio_s1   <= in_prio;
    in_handle_s1 <= in_handle;
  end

  // compare against every entry
  genvar g;
  generate
    for (g = 0; g < CANQ_DEPTH; g = g + 1) begin : g_cmp
      assign le_s1[g] = q_valid[g] & (q_prio[g*CAN_PRIO_W+:CAN_PRIO_W] <= in_prio_s1);
    end
  endgenerate

  // The queue changes at the end of this cycle, so the compare result is
  // corrected before it is registered. The queue stays sorted, so the entries
  // at or below the new value always form a run from the head, and only its
  // length moves: one more when the s2 entry goes in at or below the new
  // value, one less when the head leaves from inside the run.
  assign after_s2_s1 = in_prio_s2 <= in_prio_s1;
  assign inc_s1 = ins_s2 & after_s2_s1;
  assign dec_s1 = pop & le_s1[0];

  always @(*) begin
    case ({
      inc_s1, dec_s1
    })
      2'b10:   le_adj_s1 = {le_s1[CANQ_DEPTH-2:0], 1'b1};
      2'b01:   le_adj_s1 = {1'b0, le_s1[CANQ_DEPTH-1:1]};
      default: le_adj_s1 = le_s1;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_s2 <= 1'b0;
    end else begin
      in_valid_s2 <= in_valid_s1;
    end
  end

  always @(posedge clk) begin
    in_prio_s2   <= in_prio_s1;
    in_handle_s2 <= in_handle_s1;
    le_s2        <= le_adj_s1;
  end

  // insert or drop
  assign ins_s2 = in_valid_s2 & (~q_valid[CANQ_DEPTH-1] | pop);
  assign drop_valid = in_valid_s2 & q_valid[CANQ_DEPTH-1] & ~pop;
  assign drop_handle = in_handle_s2;

  // shift entries
  wire [(CANQ_DEPTH+1)*ENTRY_BITS-1:0] q_entry_ext;
  wire [CANQ_DEPTH+1:0] le_ext;
  wire [ENTRY_BITS-1:0] new_entry;

  assign new_entry = {in_prio_s2, in_handle_s2};
  assign le_ext = {1'b0, le_s2, 1'b1};

  generate
    for (g = 0; g < CANQ_DEPTH; g = g + 1) begin : g_ext
      assign q_entry_ext[g*ENTRY_BITS+:ENTRY_BITS] = {
        q_prio[g*CAN_PRIO_W+:CAN_PRIO_W], q_handle[g*CELL_IDX_W+:CELL_IDX_W]
      };
    end
  endgenerate

  assign q_entry_ext[CANQ_DEPTH*ENTRY_BITS+:ENTRY_BITS] =
      q_entry_ext[(CANQ_DEPTH-1)*ENTRY_BITS+:ENTRY_BITS];

  // le_ext[j+1] is le_s2[j], le_ext[0] stands for the slot before the head
  generate
    for (g = 0; g < CANQ_DEPTH; g = g + 1) begin : g_entry
      reg  [ENTRY_BITS-1:0] next_entry;
      wire [ENTRY_BITS-1:0] below;
      wire [ENTRY_BITS-1:0] here;
      wire [ENTRY_BITS-1:0] above;

      if (g == 0) begin : g_head
        assign below = q_entry_ext[0+:ENTRY_BITS];
      end else begin : g_body
        assign below = q_entry_ext[(g-1)*ENTRY_BITS+:ENTRY_BITS];
      end
      assign here  = q_entry_ext[g*ENTRY_BITS+:ENTRY_BITS];
      assign above = q_entry_ext[(g+1)*ENTRY_BITS+:ENTRY_BITS];

      always @(*) begin
        case ({
          ins_s2, pop
        })
          2'b10: begin
            if (le_ext[g+1]) begin
              next_entry = here;
            end else if (le_ext[g]) begin
              next_entry = new_entry;
            end else begin
              next_entry = below;
            end
          end
          2'b11: begin
            if (le_ext[g+2]) begin
              next_entry = above;
            end else if (le_ext[g+1] || (g == 0)) begin
              next_entry = new_entry;
            end else begin
              next_entry = here;
            end
          end
          2'b01:   next_entry = above;
          default: next_entry = here;
        endcase
      end

      always @(posedge clk) begin
        q_prio[g*CAN_PRIO_W+:CAN_PRIO_W]   <= next_entry[CELL_IDX_W+:CAN_PRIO_W];
        q_handle[g*CELL_IDX_W+:CELL_IDX_W] <= next_entry[0+:CELL_IDX_W];
      end
    end
  endgenerate

  // occupancy
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_valid <= {CANQ_DEPTH{1'b0}};
    end else begin
      case ({
        ins_s2, pop
      })
        2'b10:   q_valid <= {q_valid[CANQ_DEPTH-2:0], 1'b1};
        2'b01:   q_valid <= {1'b0, q_valid[CANQ_DEPTH-1:1]};
        default: q_valid <= q_valid;
      endcase
    end
  end

  assign head_valid  = q_valid[0];
  assign head_prio   = q_prio[0+:CAN_PRIO_W];
  assign head_handle = q_handle[0+:CELL_IDX_W];

endmodule
