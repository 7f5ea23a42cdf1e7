module cvy_ram_tp_packed (
    clk,
    rd_en,
    rd_addr,
    rd_data,
    wr_en,
    wr_addr,
    wr_data
);

  parameter DEPTH = 4096;
  parameter WIDTH = 12;
  parameter LANES = 16;

  localparam ADDR_W = $clog2(DEPTH);

  input wire clk;
  input wire rd_en;
  input wire [ADDR_W-1:0] rd_addr;
  output wire [WIDTH-1:0] rd_data;
  input wire wr_en;
  input wire [ADDR_W-1:0] wr_addr;
  input wire [WIDTH-1:0] wr_data;

`ifdef CVY_MACROS
  // register file macros and the choice among them
  `include "cvy_regfile.vh"

  localparam USE_MACROS = (DEPTH * WIDTH > FLOP_LIMIT);
`else
  localparam USE_MACROS = 0;
`endif

  generate
    if (!USE_MACROS) begin : g_array
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_q;

      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
        if (rd_en) begin
          rd_data_q <= mem[rd_addr];
        end
      end

      assign rd_data = rd_data_q;
    end
  endgenerate

`ifdef CVY_MACROS
  genvar row;
  genvar col;
  genvar lane;

  generate
    if (USE_MACROS) begin : g_macro
      // LANES entries to a word, the lane in the low address bits
      localparam LANE_W = $clog2(LANES);
      localparam WORDS = (DEPTH + LANES - 1) / LANES;
      localparam WORD_W = LANES * WIDTH;
      localparam WORD_ADDR_W = ADDR_W - LANE_W;
      localparam MACRO = best_macro(WORDS, WORD_W);
      localparam TILE_DEPTH = macro_depth(MACRO);
      localparam TILE_WIDTH = macro_width(MACRO);
      localparam TILE_ADDR_W = $clog2(TILE_DEPTH);
      localparam ROWS = (WORDS + TILE_DEPTH - 1) / TILE_DEPTH;
      localparam COLS = (WORD_W + TILE_WIDTH - 1) / TILE_WIDTH;
      localparam ROW_BITS = COLS * TILE_WIDTH;

      wire [WORD_ADDR_W-1:0] rd_word;
      wire [WORD_ADDR_W-1:0] wr_word;
      wire [LANE_W-1:0] rd_lane;
      wire [LANE_W-1:0] wr_lane;
      wire [TILE_ADDR_W-1:0] tile_rd_addr;
      wire [TILE_ADDR_W-1:0] tile_wr_addr;
      wire [ROWS-1:0] rd_row_hit;
      wire [ROWS-1:0] wr_row_hit;
      wire [ROW_BITS-1:0] tile_wr_data;
      wire [ROW_BITS-1:0] tile_wr_mask;
      wire [ROWS*ROW_BITS-1:0] tile_rd_data;
      wire [ROWS*LANES-1:0] rd_entry_hit;
      reg [ROWS*LANES-1:0] entry_read_q;
      reg [WIDTH-1:0] rd_data_mux;
      integer row_index;
      integer lane_index;

      assign rd_word = rd_addr[ADDR_W-1:LANE_W];
      assign wr_word = wr_addr[ADDR_W-1:LANE_W];
      assign rd_lane = rd_addr[LANE_W-1:0];
      assign wr_lane = wr_addr[LANE_W-1:0];

      // depth split
      if (WORD_ADDR_W > TILE_ADDR_W) begin : g_deep
        localparam SEL_W = WORD_ADDR_W - TILE_ADDR_W;
        wire [SEL_W-1:0] rd_sel;
        wire [SEL_W-1:0] wr_sel;

        assign rd_sel = rd_word[WORD_ADDR_W-1:TILE_ADDR_W];
        assign wr_sel = wr_word[WORD_ADDR_W-1:TILE_ADDR_W];
        assign tile_rd_addr = rd_word[TILE_ADDR_W-1:0];
        assign tile_wr_addr = wr_word[TILE_ADDR_W-1:0];

        for (row = 0; row < ROWS; row = row + 1) begin : g_hit
          localparam [SEL_W-1:0] ROW_ID = row;
          assign rd_row_hit[row] = (rd_sel == ROW_ID);
          assign wr_row_hit[row] = (wr_sel == ROW_ID);
        end
      end else if (WORD_ADDR_W == TILE_ADDR_W) begin : g_fit
        assign tile_rd_addr = rd_word;
        assign tile_wr_addr = wr_word;
        assign rd_row_hit   = 1'b1;
        assign wr_row_hit   = 1'b1;
      end else begin : g_pad
        assign tile_rd_addr = {{(TILE_ADDR_W - WORD_ADDR_W) {1'b0}}, rd_word};
        assign tile_wr_addr = {{(TILE_ADDR_W - WORD_ADDR_W) {1'b0}}, wr_word};
        assign rd_row_hit   = 1'b1;
        assign wr_row_hit   = 1'b1;
      end

      // the entry goes to every lane and the mask picks one
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        localparam [LANE_W-1:0] LANE_ID = lane;
        assign tile_wr_data[lane*WIDTH+:WIDTH] = wr_data;
        assign tile_wr_mask[lane*WIDTH+:WIDTH] = {WIDTH{wr_lane == LANE_ID}};
      end

      if (ROW_BITS > WORD_W) begin : g_wide
        assign tile_wr_data[ROW_BITS-1:WORD_W] = {(ROW_BITS - WORD_W) {1'b0}};
        assign tile_wr_mask[ROW_BITS-1:WORD_W] = {(ROW_BITS - WORD_W) {1'b0}};
      end

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire tile_ren;

        assign tile_ren = rd_en & rd_row_hit[row];

        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_hit_lane
          localparam [LANE_W-1:0] LANE_ID = lane;
          assign rd_entry_hit[row*LANES+lane] = rd_row_hit[row] & (rd_lane == LANE_ID);
        end

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire tile_wen;
          wire [TILE_WIDTH-1:0] tile_wd;
          wire [TILE_WIDTH-1:0] tile_wm;
          wire [TILE_WIDTH-1:0] tile_rd;

          assign tile_wd = tile_wr_data[col*TILE_WIDTH+:TILE_WIDTH];
          assign tile_wm = tile_wr_mask[col*TILE_WIDTH+:TILE_WIDTH];
          assign tile_wen = wr_en & wr_row_hit[row] & (|tile_wm);
          assign tile_rd_data[(row*COLS+col)*TILE_WIDTH+:TILE_WIDTH] = tile_rd;

          case (MACRO)
            0: begin : g_32x46
              fakeregfile_32x46 u_macro (
                  .rclk(clk),
                  .ren_in(tile_ren),
                  .raddr_in(tile_rd_addr),
                  .rdata_out(tile_rd),
                  .wclk(clk),
                  .wen_in(tile_wen),
                  .waddr_in(tile_wr_addr),
                  .wdata_in(tile_wd),
                  .wmask_in(tile_wm)
              );
            end
            1: begin : g_64x64
              fakeregfile_64x64 u_macro (
                  .rclk(clk),
                  .ren_in(tile_ren),
                  .raddr_in(tile_rd_addr),
                  .rdata_out(tile_rd),
                  .wclk(clk),
                  .wen_in(tile_wen),
                  .waddr_in(tile_wr_addr),
                  .wdata_in(tile_wd),
                  .wmask_in(tile_wm)
              );
            end
            default:
            begin : g_128x64
              fakeregfile_128x64 u_macro (
                  .rclk(clk),
                  .ren_in(tile_ren),
                  .raddr_in(tile_rd_addr),
                  .rdata_out(tile_rd),
                  .wclk(clk),
                  .wen_in(tile_wen),
                  .waddr_in(tile_wr_addr),
                  .wdata_in(tile_wd),
                  .wmask_in(tile_wm)
              );
            end
          endcase
        end
      end

      // Row and lane of the last read are kept as one select bit per entry
      // of a word row. A lane index behind the row mux fanned out to every
      // bit of a wide entry and was slower than this flat AND-OR.
      always @(posedge clk) begin
        if (rd_en) begin
          entry_read_q <= rd_entry_hit;
        end
      end

      always @* begin
        rd_data_mux = {WIDTH{1'b0}};
        for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin
          for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
            rd_data_mux = rd_data_mux |
                (tile_rd_data[row_index*ROW_BITS+lane_index*WIDTH+:WIDTH] &
                {WIDTH{entry_read_q[row_index*LANES+lane_index]}});
          end
        end
      end

      assign rd_data = rd_data_mux;
    end
  endgenerate
`endif

endmodule
