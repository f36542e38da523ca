// ASAP7 stand-in RAM macro shapes and the tiling choice of the RAM wrappers.
package kfs_macro_pkg;

  localparam int unsigned FLOP_ARRAY_MAX = 4096;  // larger arrays use macros
  localparam int unsigned GROUP_MACROS = 32;  // macros served by one copy of the port registers
  localparam int unsigned READ_SLICE_WIDTH = 32;  // read bits served by one copy of the row select

  // SINGLE-PORT SHAPES
  localparam int unsigned SP_SHAPES = 9;

  function automatic int unsigned sp_depth(int unsigned shape);
    case (shape)
      0: return 2048;
      1: return 256;
      2: return 64;
      3: return 128;
      4: return 256;
      5: return 256;
      6: return 64;
      7: return 64;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned sp_width(int unsigned shape);
    case (shape)
      0: return 39;
      1: return 256;
      2: return 256;
      3: return 64;
      4: return 32;
      5: return 34;
      6: return 21;
      7: return 25;
      default: return 28;
    endcase
  endfunction

  // TWO-PORT SHAPES
  localparam int unsigned RF_SHAPES = 3;

  function automatic int unsigned rf_depth(int unsigned shape);
    case (shape)
      0: return 128;
      1: return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned rf_width(int unsigned shape);
    case (shape)
      0: return 64;
      1: return 64;
      default: return 46;
    endcase
  endfunction

  // TILING CHOICE
  // The shape with the least macro capacity wins. Fewer tiles break a tie, and
  // then fewer tile rows, which keeps the read multiplexer narrow.
  function automatic int unsigned tiles(int unsigned width, int unsigned depth,
                                        int unsigned tile_width, int unsigned tile_depth);
    return ((width + tile_width - 1) / tile_width) * ((depth + tile_depth - 1) / tile_depth);
  endfunction

  function automatic int unsigned best_sp_shape(int unsigned width, int unsigned depth);
    int unsigned best = 0;
    int unsigned best_bits = 0;
    int unsigned best_tiles = 0;
    int unsigned best_rows = 0;
    for (int unsigned shape = 0; shape < SP_SHAPES; shape++) begin
      int unsigned count = tiles(width, depth, sp_width(shape), sp_depth(shape));
      int unsigned bits = count * sp_width(shape) * sp_depth(shape);
      int unsigned rows = (depth + sp_depth(shape) - 1) / sp_depth(shape);
      if (shape == 0 || bits < best_bits || (bits == best_bits && count < best_tiles) ||
          (bits == best_bits && count == best_tiles && rows < best_rows)) begin
        best = shape;
        best_bits = bits;
        best_tiles = count;
        best_rows = rows;
      end
    end
    return best;
  endfunction

  // The shape with the fewest macros wins, and then the least capacity.
  function automatic int unsigned fewest_sp_shape(int unsigned width, int unsigned depth);
    int unsigned best = 0;
    int unsigned best_bits = 0;
    int unsigned best_tiles = 0;
    for (int unsigned shape = 0; shape < SP_SHAPES; shape++) begin
      int unsigned count = tiles(width, depth, sp_width(shape), sp_depth(shape));
      int unsigned bits = count * sp_width(shape) * sp_depth(shape);
      if (shape == 0 || count < best_tiles || (count == best_tiles && bits < best_bits)) begin
        best = shape;
        best_bits = bits;
        best_tiles = count;
      end
    end
    return best;
  endfunction

  function automatic int unsigned best_rf_shape(int unsigned width, int unsigned depth);
    int unsigned best = 0;
    int unsigned best_bits = 0;
    int unsigned best_tiles = 0;
    int unsigned best_rows = 0;
    for (int unsigned shape = 0; shape < RF_SHAPES; shape++) begin
      int unsigned count = tiles(width, depth, rf_width(shape), rf_depth(shape));
      int unsigned bits = count * rf_width(shape) * rf_depth(shape);
      int unsigned rows = (depth + rf_depth(shape) - 1) / rf_depth(shape);
      if (shape == 0 || bits < best_bits || (bits == best_bits && count < best_tiles) ||
          (bits == best_bits && count == best_tiles && rows < best_rows)) begin
        best = shape;
        best_bits = bits;
        best_tiles = count;
        best_rows = rows;
      end
    end
    return best;
  endfunction

endpackage
