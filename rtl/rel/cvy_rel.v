module cvy_rel (
    clk,
    rst_n,
    rel_init_done,
    time_ns,
    epoch,
    cfg_delay_ns,
    sta_out_valid,
    sta_out_dest,
    sta_out_entry,
    sta_out_delayed,
    sta_out_delay_class,
    sta_out_stamp,
    rel_enq_valid,
    rel_enq_entry
);

  `include "cvy_defs.vh"

  localparam NUM_DELAY_CLASS = 8;
  localparam DELAY_W = 32;
  localparam DUE_W = 18;
  localparam DUE_TAG_W = DUE_W + EPOCH_W;
  localparam RELEASE_DEPTH = 256;
  localparam HOLD_DEPTH = 256;
  localparam COUNT_W = 9;
  // room kept in every release fifo for moves already under way
  localparam [COUNT_W-1:0] MOVE_LIMIT = RELEASE_DEPTH - 4;

  input wire clk;
  input wire rst_n;
  output reg rel_init_done;
  input wire [TIME_W-1:0] time_ns;
  input wire [EPOCH_W-1:0] epoch;
  input wire [NUM_DELAY_CLASS*DELAY_W-1:0] cfg_delay_ns;
  input wire sta_out_valid;
  input wire [NUM_PORT-1:0] sta_out_dest;
  input wire [ENQ_W-1:0] sta_out_entry;
  input wire sta_out_delayed;
  input wire [DELAY_CLASS_W-1:0] sta_out_delay_class;
  input wire [STAMP_W-1:0] sta_out_stamp;
  output reg [NUM_PORT-1:0] rel_enq_valid;
  output wire [NUM_PORT*ENQ_W-1:0] rel_enq_entry;

  wire imm_valid;
  wire [NUM_PORT-1:0] imm_dest;
  wire [ENQ_W-1:0] imm_entry;
  reg move_ready;
  wire move_valid;
  wire [NUM_PORT-1:0] move_dest;
  wire [ENQ_W-1:0] move_entry;
  wire [DUE_W-1:0] move_due;
  wire [EPOCH_W-1:0] move_epoch;
  wire [NUM_PORT-1:0] release_crowded;
  wire [DUE_W-1:0] now_ns;

  assign now_ns = time_ns[DUE_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_init_done <= 1'b0;
    end else begin
      rel_init_done <= 1'b1;
    end
  end

  cvy_rel_cal u_cal (
      .clk(clk),
      .rst_n(rst_n),
      .time_ns(time_ns),
      .epoch(epoch),
      .cfg_delay_ns(cfg_delay_ns),
      .sta_out_valid(sta_out_valid),
      .sta_out_dest(sta_out_dest),
      .sta_out_entry(sta_out_entry),
      .sta_out_delayed(sta_out_delayed),
      .sta_out_delay_class(sta_out_delay_class),
      .sta_out_stamp(sta_out_stamp),
      .imm_valid(imm_valid),
      .imm_dest(imm_dest),
      .imm_entry(imm_entry),
      .move_ready(move_ready),
      .move_valid(move_valid),
      .move_dest(move_dest),
      .move_entry(move_entry),
      .move_due(move_due),
      .move_epoch(move_epoch)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_ready <= 1'b0;
    end else begin
      move_ready <= (release_crowded == {NUM_PORT{1'b0}});
    end
  end

  // per egress: release fifo first, then immediate entries in order
  genvar port;

  generate
    for (port = 0; port < NUM_PORT; port = port + 1) begin : g_port
      wire release_head_valid;
      wire [DUE_TAG_W+ENQ_W-1:0] release_head;
      wire [COUNT_W-1:0] release_count;
      wire [DUE_W-1:0] release_due;
      wire [EPOCH_W-1:0] release_epoch;
      wire [DUE_W-1:0] past_due;
      wire release_now;
      wire hold_head_valid;
      wire [ENQ_W-1:0] hold_head;
      wire [COUNT_W-1:0] hold_count;
      wire hold_push;
      wire hold_pop;
      wire direct;
      reg [ENQ_W-1:0] enq_entry;

      cvy_rel_fifo #(
          .DEPTH(RELEASE_DEPTH),
          .WIDTH(DUE_TAG_W + ENQ_W)
      ) u_release (
          .clk(clk),
          .rst_n(rst_n),
          .push(move_valid && move_dest[port]),
          .push_data({move_epoch, move_due, move_entry}),
          .pop(release_now),
          .head_valid(release_head_valid),
          .head_data(release_head),
          .count(release_count)
      );

      assign {release_epoch, release_due} = release_head[ENQ_W+:DUE_TAG_W];
      assign past_due = now_ns - release_due;
      assign release_now = release_head_valid && ((release_epoch != epoch) || !past_due[DUE_W-1]);
      assign release_crowded[port] = (release_count >= MOVE_LIMIT);

      cvy_rel_fifo #(
          .DEPTH(HOLD_DEPTH),
          .WIDTH(ENQ_W)
      ) u_hold (
          .clk(clk),
          .rst_n(rst_n),
          .push(hold_push),
          .push_data(imm_entry),
          .pop(hold_pop),
          .head_valid(hold_head_valid),
          .head_data(hold_head),
          .count(hold_count)
      );

      assign hold_push = imm_valid && imm_dest[port] && (release_now || hold_count != {COUNT_W{1'b0}});
      assign hold_pop = hold_head_valid && !release_now;
      assign direct = imm_valid && imm_dest[port] && !release_now && (hold_count == {COUNT_W{1'b0}});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rel_enq_valid[port] <= 1'b0;
          enq_entry <= {ENQ_W{1'b0}};
        end else begin
          rel_enq_valid[port] <= release_now || hold_pop || direct;
          if (release_now) begin
            enq_entry <= release_head[ENQ_W-1:0];
          end else if (hold_pop) begin
            enq_entry <= hold_head;
          end else if (direct) begin
            enq_entry <= imm_entry;
          end
        end
      end

      assign rel_enq_entry[port*ENQ_W+:ENQ_W] = enq_entry;
    end
  endgenerate

endmodule
