package kntb_ram_macro_pkg;

  // arrays of this size or less stay in flops
  localparam int FLOP_MAX_BITS = 4096;
  localparam int NO_MACRO = -1;

  typedef enum int {
    MACRO_SINGLE_PORT,
    MACRO_ONE_READ_ONE_WRITE
  } macro_kind_e;

  localparam int SINGLE_PORT_COUNT = 15;
  localparam int ONE_READ_ONE_WRITE_COUNT = 3;

  // macro catalogs of the PDK, indexed as the case items of the RAM wrappers
  // verilator coverage_off
  function automatic int macro_count(input macro_kind_e kind);
    return (kind == MACRO_SINGLE_PORT) ? SINGLE_PORT_COUNT : ONE_READ_ONE_WRITE_COUNT;
  endfunction

  function automatic int macro_depth(input macro_kind_e kind, input int macro);
    if (kind == MACRO_ONE_READ_ONE_WRITE) begin
      case (macro)
        0: return 128;
        1: return 64;
        2: return 32;
        default: return 1;
      endcase
    end
    case (macro)
      0: return 128;
      1: return 256;
      2: return 256;
      3: return 256;
      4: return 64;
      5: return 64;
      6: return 64;
      7: return 64;
      8: return 2048;
      9: return 256;
      10: return 256;
      11: return 512;
      12: return 32;
      13: return 64;
      14: return 64;
      default: return 1;
    endcase
  endfunction

  function automatic int macro_width(input macro_kind_e kind, input int macro);
    if (kind == MACRO_ONE_READ_ONE_WRITE) begin
      case (macro)
        0: return 64;
        1: return 64;
        2: return 46;
        default: return 1;
      endcase
    end
    case (macro)
      0: return 64;
      1: return 32;
      2: return 34;
      3: return 256;
      4: return 256;
      5: return 21;
      6: return 25;
      7: return 28;
      8: return 39;
      9: return 64;
      10: return 128;
      11: return 8;
      12: return 46;
      13: return 20;
      14: return 22;
      default: return 1;
    endcase
  endfunction

  // macro with the fewest padded bits, then the fewest tiles
  function automatic int select_macro(input macro_kind_e kind, input int depth, input int width);
    int best;
    int best_bits;
    int best_tiles;
    int columns;
    int bits;
    int tiles;
    if (depth * width <= FLOP_MAX_BITS) begin
      return NO_MACRO;
    end
    best = NO_MACRO;
    best_bits = 0;
    best_tiles = 0;
    for (int macro = 0; macro < macro_count(kind); macro++) begin
      if (depth % macro_depth(kind, macro) == 0) begin
        columns = (width + macro_width(kind, macro) - 1) / macro_width(kind, macro);
        bits = columns * macro_width(kind, macro);
        tiles = columns * (depth / macro_depth(kind, macro));
        if (best == NO_MACRO || bits < best_bits || (bits == best_bits && tiles < best_tiles)) begin
          best = macro;
          best_bits = bits;
          best_tiles = tiles;
        end
      end
    end
    return best;
  endfunction
  // verilator coverage_on

endpackage
