// ASAP7 RAM macro tables and the tiling choice of the RAM wrappers
package afl_ram_pkg;

  // Arrays up to this size are flops
  localparam int unsigned FLOP_LIMIT_BITS = 4096;

  // Each macro instance costs about this many bits of area in periphery, so
  // a tiling of many small macros loses to a few larger ones.
  localparam int unsigned TILE_OVERHEAD_BITS = 2048;

  typedef enum int unsigned {
    MACRO_SINGLE_PORT,
    MACRO_REGFILE
  } afl_macro_kind_e;

  function automatic int unsigned macro_count(input afl_macro_kind_e kind);
    return kind == MACRO_SINGLE_PORT ? 15 : 3;
  endfunction

  // Single port: fakeram7_{64x21,64x25,64x28,64x256,128x64,256x32,256x34,256x256,2048x39},
  // fakeram_{32x46,64x20,64x22,256x64,256x128,512x8}; register files:
  // fakeregfile_{32x46,64x64,128x64}
  function automatic int unsigned macro_depth(input afl_macro_kind_e kind,
                                              input int unsigned index);
    if (kind == MACRO_REGFILE) begin
      case (index)
        0: return 32;
        1: return 64;
        default: return 128;
      endcase
    end
    case (index)
      0, 1, 2, 3: return 64;
      4: return 128;
      5, 6, 7: return 256;
      8: return 2048;
      9: return 32;
      10, 11: return 64;
      12, 13: return 256;
      default: return 512;
    endcase
  endfunction

  function automatic int unsigned macro_width(input afl_macro_kind_e kind,
                                              input int unsigned index);
    if (kind == MACRO_REGFILE) begin
      return index == 0 ? 46 : 64;
    end
    case (index)
      0: return 21;
      1: return 25;
      2: return 28;
      3: return 256;
      4: return 64;
      5: return 32;
      6: return 34;
      7: return 256;
      8: return 39;
      9: return 46;
      10: return 20;
      11: return 22;
      12: return 64;
      13: return 128;
      default: return 8;
    endcase
  endfunction

  // Macro with the fewest wasted bits plus instance overhead; ties go to fewer instances
  function automatic int unsigned pick_macro(input afl_macro_kind_e kind, input int unsigned width,
                                             input int unsigned depth);
    int unsigned best_cost = 0;
    int unsigned best_tiles = 0;
    int unsigned best = 0;
    for (int unsigned index = 0; index < macro_count(kind); index++) begin
      int unsigned macro_bits = macro_depth(kind, index) * macro_width(kind, index);
      int unsigned banks = (depth + macro_depth(kind, index) - 1) / macro_depth(kind, index);
      int unsigned columns = (width + macro_width(kind, index) - 1) / macro_width(kind, index);
      int unsigned tiles = banks * columns;
      int unsigned cost = tiles * (macro_bits + TILE_OVERHEAD_BITS) - width * depth;
      if (index == 0 || cost < best_cost || (cost == best_cost && tiles < best_tiles)) begin
        best = index;
        best_cost = cost;
        best_tiles = tiles;
      end
    end
    return best;
  endfunction

endpackage
