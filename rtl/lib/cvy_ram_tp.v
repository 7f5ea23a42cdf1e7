module cvy_ram_tp (
    clk,
    rd_en,
    rd_addr,
    rd_data,
    wr_en,
    wr_addr,
    wr_data
);

  parameter DEPTH = 64;
  parameter WIDTH = 32;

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

  generate
    if (USE_MACROS) begin : g_macro
      localparam MACRO = best_macro(DEPTH, WIDTH);
      localparam TILE_DEPTH = macro_depth(MACRO);
      localparam TILE_WIDTH = macro_width(MACRO);
      localparam TILE_ADDR_W = $clog2(TILE_DEPTH);
      localparam ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
      localparam COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
      localparam ROW_BITS = COLS * TILE_WIDTH;

      wire [TILE_ADDR_W-1:0] tile_rd_addr;
      wire [TILE_ADDR_W-1:0] tile_wr_addr;
      wire [ROWS-1:0] rd_row_hit;
      wire [ROWS-1:0] wr_row_hit;
      wire [ROW_BITS-1:0] tile_wr_data;
      wire [ROWS*ROW_BITS-1:0] tile_rd_data;
      reg [ROWS-1:0] row_read_q;
      reg [ROW_BITS-1:0] rd_data_mux;
      integer index;

      // depth split
      if (ADDR_W > TILE_ADDR_W) begin : g_deep
        localparam SEL_W = ADDR_W - TILE_ADDR_W;
        wire [SEL_W-1:0] rd_sel;
        wire [SEL_W-1:0] wr_sel;

        assign rd_sel = rd_addr[ADDR_W-1:TILE_ADDR_W];
        assign wr_sel = wr_addr[ADDR_W-1:TILE_ADDR_W];
        assign tile_rd_addr = rd_addr[TILE_ADDR_W-1:0];
        assign tile_wr_addr = wr_addr[TILE_ADDR_W-1:0];

        for (row = 0; row < ROWS; row = row + 1) begin : g_hit
          localparam [SEL_W-1:0] ROW_ID = row;
          assign rd_row_hit[row] = (rd_sel == ROW_ID);
          assign wr_row_hit[row] = (wr_sel == ROW_ID);
        end
      end else if (ADDR_W == TILE_ADDR_W) begin : g_fit
        assign tile_rd_addr = rd_addr;
        assign tile_wr_addr = wr_addr;
        assign rd_row_hit   = 1'b1;
        assign wr_row_hit   = 1'b1;
      end else begin : g_pad
        assign tile_rd_addr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
        assign tile_wr_addr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
        assign rd_row_hit   = 1'b1;
        assign wr_row_hit   = 1'b1;
      end

      // width split
      if (ROW_BITS > WIDTH) begin : g_wide
        assign tile_wr_data = {{(ROW_BITS - WIDTH) {1'b0}}, wr_data};
      end else begin : g_exact
        assign tile_wr_data = wr_data;
      end

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire tile_ren;
        wire tile_wen;

        assign tile_ren = rd_en & rd_row_hit[row];
        assign tile_wen = wr_en & wr_row_hit[row];

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire [TILE_WIDTH-1:0] tile_wd;
          wire [TILE_WIDTH-1:0] tile_rd;

          assign tile_wd = tile_wr_data[col*TILE_WIDTH+:TILE_WIDTH];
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
                  .wmask_in({TILE_WIDTH{1'b1}})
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
                  .wmask_in({TILE_WIDTH{1'b1}})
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
                  .wmask_in({TILE_WIDTH{1'b1}})
              );
            end
          endcase
        end
      end

      // the macros hold rdata_out between reads, so only the row of the
      // last read needs remembering
      always @(posedge clk) begin
        if (rd_en) begin
          row_read_q <= rd_row_hit;
        end
      end

      always @* begin
        rd_data_mux = {ROW_BITS{1'b0}};
        for (index = 0; index < ROWS; index = index + 1) begin
          rd_data_mux = rd_data_mux |
              (tile_rd_data[index*ROW_BITS+:ROW_BITS] & {ROW_BITS{row_read_q[index]}});
        end
      end

      assign rd_data = rd_data_mux[WIDTH-1:0];
    end
  endgenerate
`endif

endmodule
