module cvy_rel (
    clk,
    rst_n,
    rel_init_done,
    time_ns,
    epoch,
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

  input wire clk;
  input wire rst_n;
  output reg rel_init_done;
  input wire [TIME_W-1:0] time_ns;
  input wire [EPOCH_W-1:0] epoch;
  input wire sta_out_valid;
  input wire [NUM_PORT-1:0] sta_out_dest;
  input wire [ENQ_W-1:0] sta_out_entry;
  input wire sta_out_delayed;
  input wire [DELAY_CLASS_W-1:0] sta_out_delay_class;
  input wire [STAMP_W-1:0] sta_out_stamp;
  output reg [NUM_PORT-1:0] rel_enq_valid;
  output wire [NUM_PORT*ENQ_W-1:0] rel_enq_entry;

  reg [ENQ_W-1:0] entry;

  // time, epoch and the release mode wait for the fixed-delay path, until
  // then every outcome is released at once
  wire unused_release_mode;

  assign unused_release_mode = ^{time_ns, epoch, sta_out_delayed, sta_out_delay_class, sta_out_stamp};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_init_done <= 1'b0;
    end else begin
      rel_init_done <= 1'b1;
    end
  end

  // immediate release to every destination
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_enq_valid <= {NUM_PORT{1'b0}};
      entry <= {ENQ_W{1'b0}};
    end else begin
      rel_enq_valid <= sta_out_valid ? sta_out_dest : {NUM_PORT{1'b0}};
      if (sta_out_valid) begin
        entry <= sta_out_entry;
      end
    end
  end

  assign rel_enq_entry = {NUM_PORT{entry}};

endmodule
