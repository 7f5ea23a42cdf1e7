// arrays up to this many bits stay in flops
localparam FLOP_LIMIT = 4096;

// keep-out ring charged around every macro, in units of 10 nm
localparam HALO = 200;

localparam NUM_MACRO = 3;

// register file macro table: words, bits, outline in units of 10 nm
function integer macro_depth(input integer index);
  begin
    case (index)
      0: macro_depth = 32;
      1: macro_depth = 64;
      default: macro_depth = 128;
    endcase
  end
endfunction

function integer macro_width(input integer index);
  begin
    case (index)
      0: macro_width = 46;
      default: macro_width = 64;
    endcase
  end
endfunction

function integer macro_x(input integer index);
  begin
    case (index)
      0: macro_x = 608;
      default: macro_x = 836;
    endcase
  end
endfunction

function integer macro_y(input integer index);
  begin
    case (index)
      0: macro_y = 1680;
      1: macro_y = 2800;
      default: macro_y = 3360;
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
