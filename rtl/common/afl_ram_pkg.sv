// ASAP7 RAM macro tables and the tiling choice of the RAM wrappers
package afl_ram_pkg;

  // Arrays up to this size are flops
  localparam int unsigned FLOP_LIMIT_BITS = 4096;

  // Macros are placed with a 2 um halo on every side, which the tiling cost
  // counts, so a tiling of many small macros pays for its halos.
  localparam int unsigned HALO_NM = 2000;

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

  // Footprint from the PDK's LEF, in nm
  function automatic int unsigned macro_size_x(input afl_macro_kind_e kind,
                                               input int unsigned index);
    if (kind == MACRO_REGFILE) begin
      return index == 0 ? 6080 : 8360;
    end
    case (index)
      0: return 5510;
      1: return 13110;
      2: return 14630;
      3, 7: return 33250;
      4, 12, 13: return 16720;
      5: return 8360;
      6: return 8930;
      8: return 20330;
      9: return 6080;
      10: return 5320;
      11: return 5890;
      default: return 4180;
    endcase
  endfunction

  function automatic int unsigned macro_size_y(input afl_macro_kind_e kind,
                                               input int unsigned index);
    if (kind == MACRO_REGFILE) begin
      case (index)
        0: return 16800;
        1: return 28000;
        default: return 33600;
      endcase
    end
    case (index)
      0, 9, 10, 11: return 11200;
      1, 2: return 6000;
      3: return 46800;
      4: return 21600;
      5, 6, 12, 14: return 42000;
      7, 13: return 84000;
      default: return 166600;
    endcase
  endfunction

  function automatic int unsigned macro_tiles(input afl_macro_kind_e kind, input int unsigned index,
                                              input int unsigned width, input int unsigned depth);
    int unsigned banks = (depth + macro_depth(kind, index) - 1) / macro_depth(kind, index);
    int unsigned columns = (width + macro_width(kind, index) - 1) / macro_width(kind, index);
    return banks * columns;
  endfunction

  function automatic longint unsigned tiling_footprint(
      input afl_macro_kind_e kind, input int unsigned index, input int unsigned width,
      input int unsigned depth);
    int unsigned placed_x = macro_size_x(kind, index) + 2 * HALO_NM;
    int unsigned placed_y = macro_size_y(kind, index) + 2 * HALO_NM;
    return 64'(macro_tiles(kind, index, width, depth)) * 64'(placed_x) * 64'(placed_y);
  endfunction

  // Tiling choice: among the tilings within a tenth of the least footprint
  // (halos included), the one with the fewest macros, then the smallest.
  // Every macro brings pin access and power straps that its halo does not
  // show, so a few more square microns buy a much shorter macro list.
  function automatic int unsigned pick_macro(input afl_macro_kind_e kind, input int unsigned width,
                                             input int unsigned depth);
    longint unsigned least = 0;
    int unsigned best = 0;
    for (int unsigned index = 0; index < macro_count(kind); index++) begin
      longint unsigned footprint = tiling_footprint(kind, index, width, depth);
      if (index == 0 || footprint < least) begin
        least = footprint;
      end
    end
    for (int unsigned index = 0; index < macro_count(kind); index++) begin
      if (tiling_footprint(kind, index, width, depth) * 10 <= least * 11) begin
        if (tiling_footprint(
                kind, best, width, depth
            ) * 10 > least * 11 || macro_tiles(
                kind, index, width, depth
            ) < macro_tiles(
                kind, best, width, depth
            ) || (macro_tiles(
                kind, index, width, depth
            ) == macro_tiles(
                kind, best, width, depth
            ) && tiling_footprint(
                kind, index, width, depth
            ) < tiling_footprint(
                kind, best, width, depth
            ))) begin
          best = index;
        end
      end
    end
    return best;
  endfunction

endpackage
