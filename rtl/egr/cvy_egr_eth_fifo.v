module cvy_egr_eth_fifo (
    clk,
    rst_n,
    push,
    push_data,
    pop,
    head_valid,
    head_data,
    count,
    full
);

  parameter DEPTH = 8;
  parameter WIDTH = 32;
  parameter SLOT_HEAD = 0;

  localparam PTR_W = $clog2(DEPTH);
  localparam CNT_W = PTR_W + 1;
  localparam [CNT_W-1:0] DEPTH_CNT = DEPTH;
  localparam GROUP_W = 16;
  localparam GROUPS = (WIDTH + GROUP_W - 1) / GROUP_W;

  input wire clk;
  input wire rst_n;
  input wire push;
  input wire [WIDTH-1:0] push_data;
  input wire pop;
  output wire head_valid;
  output wire [WIDTH-1:0] head_data;
  output reg [CNT_W-1:0] count;
  output wire full;

  reg [PTR_W:0] wr_ptr;
  reg [PTR_W:0] rd_ptr;
  reg read_s1;

  wire [WIDTH-1:0] ram_rd_data;
  wire ram_has_data;
  wire read_s0;

  // storage
  cvy_ram_tp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk(clk),
      .rd_en(read_s0),
      .rd_addr(rd_ptr[PTR_W-1:0]),
      .rd_data(ram_rd_data),
      .wr_en(push),
      .wr_addr(wr_ptr[PTR_W-1:0]),
      .wr_data(push_data)
  );

  assign ram_has_data = (wr_ptr != rd_ptr);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {(PTR_W + 1) {1'b0}};
      rd_ptr <= {(PTR_W + 1) {1'b0}};
      read_s1 <= 1'b0;
      count <= {CNT_W{1'b0}};
    end else begin
      if (push) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (read_s0) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      read_s1 <= read_s0;
      count <= count + {{(CNT_W - 1) {1'b0}}, push} - {{(CNT_W - 1) {1'b0}}, pop};
    end
  end

  assign full = (count == DEPTH_CNT);

  generate
    if (SLOT_HEAD) begin : g_slots
      // Two head slots read and written at pointers of their own, fed from
      // the read register of the RAM. Reads and slot loads are decided from
      // registers alone, so a pop that comes late from the consumer only
      // reaches the valid flags and the read pointer. The read register
      // holds an entry while both slots are full.
      reg [1:0] slot_valid;
      reg wr_sel;
      reg rd_sel;
      reg held;
      reg [WIDTH-1:0] slot0_data;
      reg [WIDTH-1:0] slot1_data;
      wire staged;
      wire move;
      wire [1:0] slot_valid_next;

      // The select and load enable of each group of 16 bits come from a
      // register copy of their own. The copies carry keep, or synthesis
      // joins them into one register with the full load.
      (* keep *) reg [GROUPS-1:0] rd_sel_copy;
      (* keep *) reg [GROUPS-1:0] slot0_free;
      (* keep *) reg [GROUPS-1:0] slot1_free;

      assign staged = read_s1 || held;
      assign move = staged && !(slot_valid[0] && slot_valid[1]);
      assign read_s0 = ram_has_data && (!staged || move);

      assign slot_valid_next[0] = (slot_valid[0] && !(pop && !rd_sel)) || (move && !wr_sel);
      assign slot_valid_next[1] = (slot_valid[1] && !(pop && rd_sel)) || (move && wr_sel);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_valid <= 2'b00;
          wr_sel <= 1'b0;
          rd_sel <= 1'b0;
          held <= 1'b0;
          rd_sel_copy <= {GROUPS{1'b0}};
          slot0_free <= {GROUPS{1'b1}};
          slot1_free <= {GROUPS{1'b1}};
        end else begin
          if (move) begin
            wr_sel <= !wr_sel;
          end
          if (pop) begin
            rd_sel <= !rd_sel;
            rd_sel_copy <= ~rd_sel_copy;
          end
          held <= staged && !move;
          slot_valid <= slot_valid_next;
          slot0_free <= {GROUPS{!slot_valid_next[0]}};
          slot1_free <= {GROUPS{!slot_valid_next[1]}};
        end
      end

      // free slots load the read register every cycle
      genvar group;
      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        localparam LSB = group * GROUP_W;
        localparam BITS = (WIDTH - LSB < GROUP_W) ? (WIDTH - LSB) : GROUP_W;

        always @(posedge clk) begin
          if (slot0_free[group]) begin
            slot0_data[LSB+:BITS] <= ram_rd_data[LSB+:BITS];
          end
          if (slot1_free[group]) begin
            slot1_data[LSB+:BITS] <= ram_rd_data[LSB+:BITS];
          end
        end

        assign head_data[LSB+:BITS] = rd_sel_copy[group] ? slot1_data[LSB+:BITS] : slot0_data[LSB+:BITS];
      end

      assign head_valid = slot_valid[0] || slot_valid[1];
    end else begin : g_shift
      reg [1:0] out_count;
      reg [WIDTH-1:0] out_data0;
      wire [1:0] out_after_pop;
      wire [1:0] out_settled;
      wire head_room;

      // Two-entry head, so that a pop every cycle is sustained. The second
      // entry stays in the read register of the RAM, which holds it until
      // the next read, and that read is issued only once the second entry
      // moves up. A read in flight arrives only while the head holds at most
      // one entry, so the head never has more than two and a pop always
      // makes room. The pop comes late from the consumer and is kept to the
      // last gate of the read.
      assign out_after_pop = out_count - {1'b0, pop};
      assign out_settled = out_after_pop + {1'b0, read_s1};
      assign head_room = (out_count == 2'd0) || ((out_count == 2'd1) && !read_s1);
      assign read_s0 = ram_has_data && (pop || head_room);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          out_count <= 2'd0;
        end else begin
          out_count <= out_settled;
        end
      end

      always @(posedge clk) begin
        if (pop || (read_s1 && (out_count == 2'd0))) begin
          out_data0 <= ram_rd_data;
        end
      end

      assign head_valid = (out_count != 2'd0);
      assign head_data = out_data0;
    end
  endgenerate

endmodule
