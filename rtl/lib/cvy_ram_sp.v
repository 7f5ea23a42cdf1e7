module cvy_ram_sp (
    clk,
    en,
    we,
    addr,
    wdata,
    rdata
);

  parameter DEPTH = 256;
  parameter WIDTH = 32;

  localparam ADDR_W = $clog2(DEPTH);

  input wire clk;
  input wire en;
  input wire we;
  input wire [ADDR_W-1:0] addr;
  input wire [WIDTH-1:0] wdata;
  output wire [WIDTH-1:0] rdata;

`ifdef CVY_MACROS
  // arrays up to this many bits stay in flops
  localparam FLOP_LIMIT = 4096;

  // keep-out ring charged around every macro, in units of 10 nm
  localparam HALO = 200;

  localparam NUM_MACRO = 9;

  // one-port macro table: words, bits, outline in units of 10 nm
  function integer macro_depth(input integer index);
    begin
      case (index)
        0: macro_depth = 64;
        1: macro_depth = 64;
        2: macro_depth = 64;
        3: macro_depth = 64;
        4: macro_depth = 128;
        5: macro_depth = 256;
        6: macro_depth = 256;
        7: macro_depth = 256;
        default: macro_depth = 2048;
      endcase
    end
  endfunction

  function integer macro_width(input integer index);
    begin
      case (index)
        0: macro_width = 21;
        1: macro_width = 25;
        2: macro_width = 28;
        3: macro_width = 256;
        4: macro_width = 64;
        5: macro_width = 32;
        6: macro_width = 34;
        7: macro_width = 256;
        default: macro_width = 39;
      endcase
    end
  endfunction

  function integer macro_x(input integer index);
    begin
      case (index)
        0: macro_x = 551;
        1: macro_x = 1311;
        2: macro_x = 1463;
        3: macro_x = 3325;
        4: macro_x = 1672;
        5: macro_x = 836;
        6: macro_x = 893;
        7: macro_x = 3325;
        default: macro_x = 2033;
      endcase
    end
  endfunction

  function integer macro_y(input integer index);
    begin
      case (index)
        0: macro_y = 1120;
        1: macro_y = 600;
        2: macro_y = 600;
        3: macro_y = 4680;
        4: macro_y = 2160;
        5: macro_y = 4200;
        6: macro_y = 4200;
        7: macro_y = 8400;
        default: macro_y = 16660;
      endcase
    end
  endfunction

  function integer macro_tiles(input integer index, input integer depth, input integer width);
    begin
      macro_tiles = ((depth + macro_depth(index) - 1) / macro_depth(index)) *
          ((width + macro_width(index) - 1) / macro_width(index));
    end
  endfunction

  // footprint in square micrometres
  function integer macro_cost(input integer index, input integer depth, input integer width);
    begin
      macro_cost = macro_tiles(index, depth, width) *
          (((macro_x(index) + 2 * HALO) * (macro_y(index) + 2 * HALO)) / 10000);
    end
  endfunction

  function integer best_macro(input integer depth, input integer width);
    integer index;
    integer best;
    integer cost;
    integer best_cost;
    integer tiles;
    integer best_tiles;
    begin
      best = 0;
      best_cost = macro_cost(0, depth, width);
      best_tiles = macro_tiles(0, depth, width);
      for (index = 1; index < NUM_MACRO; index = index + 1) begin
        cost  = macro_cost(index, depth, width);
        tiles = macro_tiles(index, depth, width);
        if ((cost < best_cost) || ((cost == best_cost) && (tiles < best_tiles))) begin
          best = index;
          best_cost = cost;
          best_tiles = tiles;
        end
      end
      best_macro = best;
    end
  endfunction

  localparam USE_MACROS = (DEPTH * WIDTH > FLOP_LIMIT);
`else
  localparam USE_MACROS = 0;
`endif

  generate
    if (!USE_MACROS) begin : g_array
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr] <= wdata;
          end else begin
            rdata_q <= mem[addr];
          end
        end
      end

      assign rdata = rdata_q;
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

      wire [TILE_ADDR_W-1:0] tile_addr;
      wire [ROWS-1:0] row_hit;
      wire [ROW_BITS-1:0] tile_wdata;
      wire [ROWS*ROW_BITS-1:0] tile_rdata;
      reg [ROWS-1:0] row_read_q;
      reg [ROW_BITS-1:0] rdata_mux;
      integer index;

      // depth split
      if (ADDR_W > TILE_ADDR_W) begin : g_deep
        localparam SEL_W = ADDR_W - TILE_ADDR_W;
        wire [SEL_W-1:0] sel;

        assign sel = addr[ADDR_W-1:TILE_ADDR_W];
        assign tile_addr = addr[TILE_ADDR_W-1:0];

        for (row = 0; row < ROWS; row = row + 1) begin : g_hit
          localparam [SEL_W-1:0] ROW_ID = row;
          assign row_hit[row] = (sel == ROW_ID);
        end
      end else if (ADDR_W == TILE_ADDR_W) begin : g_fit
        assign tile_addr = addr;
        assign row_hit   = 1'b1;
      end else begin : g_pad
        assign tile_addr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, addr};
        assign row_hit   = 1'b1;
      end

      // width split
      if (ROW_BITS > WIDTH) begin : g_wide
        assign tile_wdata = {{(ROW_BITS - WIDTH) {1'b0}}, wdata};
      end else begin : g_exact
        assign tile_wdata = wdata;
      end

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire tile_en;

        assign tile_en = en & row_hit[row];

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire [TILE_WIDTH-1:0] tile_wd;
          wire [TILE_WIDTH-1:0] tile_rd;

          assign tile_wd = tile_wdata[col*TILE_WIDTH+:TILE_WIDTH];
          assign tile_rdata[(row*COLS+col)*TILE_WIDTH+:TILE_WIDTH] = tile_rd;

          case (MACRO)
            0: begin : g_64x21
              fakeram7_64x21 u_macro (
                  .clk(clk),
                  .ce_in(tile_en),
                  .we_in(we),
                  .addr_in(tile_addr),
                  .wd_in(tile_wd),
                  .rd_out(tile_rd)
              );
            end
            1: begin : g_64x25
              fakeram7_64x25 u_macro (
                  .clk(clk),
                  .ce_in(tile_en),
                  .we_in(we),
                  .addr_in(tile_addr),
                  .wd_in(tile_wd),
                  .rd_out(tile_rd)
              );
            end
            2: begin : g_64x28
              fakeram7_64x28 u_macro (
                  .clk(clk),
                  .ce_in(tile_en),
                  .we_in(we),
                  .addr_in(tile_addr),
                  .wd_in(tile_wd),
                  .rd_out(tile_rd)
              );
            end
            3: begin : g_64x256
              fakeram7_64x256 u_macro (
                  .clk(clk),
                  .ce_in(tile_en),
                  .we_in(we),
                  .addr_in(tile_addr),
                  .wd_in(tile_wd),
                  .rd_out(tile_rd)
              );
            end
            4: begin : g_128x64
              fakeram7_128x64 u_macro (
                  .clk(clk),
                  .ce_in(tile_en),
                  .we_in(we),
                  .addr_in(tile_addr),
                  .wd_in(tile_wd),
                  .rd_out(tile_rd)
              );
            end
            5: begin : g_256x32
              fakeram7_256x32 u_macro (
                  .clk(clk),
                  .ce_in(tile_en),
                  .we_in(we),
                  .addr_in(tile_addr),
                  .wd_in(tile_wd),
                  .rd_out(tile_rd)
              );
            end
            6: begin : g_256x34
              fakeram7_256x34 u_macro (
                  .clk(clk),
                  .ce_in(tile_en),
                  .we_in(we),
                  .addr_in(tile_addr),
                  .wd_in(tile_wd),
                  .rd_out(tile_rd)
              );
            end
            7: begin : g_256x256
              fakeram7_256x256 u_macro (
                  .clk(clk),
                  .ce_in(tile_en),
                  .we_in(we),
                  .addr_in(tile_addr),
                  .wd_in(tile_wd),
                  .rd_out(tile_rd)
              );
            end
            default:
            begin : g_2048x39
              fakeram7_2048x39 u_macro (
                  .clk(clk),
                  .ce_in(tile_en),
                  .we_in(we),
                  .addr_in(tile_addr),
                  .wd_in(tile_wd),
                  .rd_out(tile_rd)
              );
            end
          endcase
        end
      end

      // the macros hold rd_out through writes and idle cycles, so only the
      // row of the last read needs remembering
      always @(posedge clk) begin
        if (en && !we) begin
          row_read_q <= row_hit;
        end
      end

      always @* begin
        rdata_mux = {ROW_BITS{1'b0}};
        for (index = 0; index < ROWS; index = index + 1) begin
          rdata_mux = rdata_mux |
              (tile_rdata[index*ROW_BITS+:ROW_BITS] & {ROW_BITS{row_read_q[index]}});
        end
      end

      assign rdata = rdata_mux[WIDTH-1:0];
    end
  endgenerate
`endif

endmodule
