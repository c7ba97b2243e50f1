// Source positions of destination pixels

class afl_ref_geom;

  static function longint sat33(longint value);
    if (value > 64'sh0_FFFF_FFFF) return 64'sh0_FFFF_FFFF;
    if (value < -64'sh1_0000_0000) return -64'sh1_0000_0000;
    return value;
  endfunction

  // floor(value * 2^shift) for either sign of shift
  static function longint shift_floor(longint value, int shift);
    if (shift >= 0) return value <<< shift;
    return value >>> (-shift);
  endfunction

  // ------------------------------------------------------------------
  // Scale mode

  // Destination offsets along source X and Y. Transpose picks the destination axis that maps to
  // each source axis, and each flip reverses the axis that maps to its own source axis.
  static function void scale_offsets(afl_slot_cfg slot, int x, int y, output int along_x,
                                     output int along_y);
    int across = x - int'(slot.dst_left);
    int down = y - int'(slot.dst_top);
    int across_flipped = int'(slot.dst_right) - 1 - x;
    int down_flipped = int'(slot.dst_bottom) - 1 - y;
    if (slot.transpose) begin
      along_x = slot.flip_x ? down_flipped : down;
      along_y = slot.flip_y ? across_flipped : across;
    end else begin
      along_x = slot.flip_x ? across_flipped : across;
      along_y = slot.flip_y ? down_flipped : down;
    end
  endfunction

  // U14.16 position p of destination offset d; column i has its center at i
  static function longint scale_position(bit [31:0] low, bit [31:0] step, int d);
    return longint'(low) + longint'(d) * longint'(step) + ((longint'(step) - 65536) >>> 1);
  endfunction

  // ------------------------------------------------------------------
  // Perspective and affine: Pu, Pv in units of 2^-16 source pixels; 0 when W <= 0

  static function bit [8:0] seed_index(longint mantissa);
    return 9'(mantissa >> 14);
  endfunction

  static function longint seed(int unsigned k);
    longint denominator = 1025 + 2 * k;
    return ((longint'(1) << 24) + denominator) / (2 * denominator);
  endfunction

  static function bit matrix_position(afl_slot_cfg slot, int x, int y, output longint pu,
                                      output longint pv);
    int m[9] = slot.geom.matrix;
    longint xh = 2 * (longint'(x) - longint'(slot.dst_left)) + 1;
    longint yh = 2 * (longint'(y) - longint'(slot.dst_top)) + 1;
    longint u = longint'(m[0]) * xh + longint'(m[1]) * yh + (longint'(m[2]) <<< 11);
    longint v = longint'(m[3]) * xh + longint'(m[4]) * yh + (longint'(m[5]) <<< 11);
    longint w = longint'(m[6]) * xh + longint'(m[7]) * yh + (longint'(m[8]) <<< 3);
    int e;
    longint mantissa;
    longint r0;
    longint d;
    longint r1;
    longint su;
    longint sv;

    if (!slot.geom.ipt_mode) begin
      pu = sat33(u >>> 9);
      pv = sat33(v >>> 9);
      return 1'b1;
    end
    pu = 0;
    pv = 0;
    if (w <= 0) return 1'b0;

    // reciprocal: table seed and one Newton step
    e = afl_fp16::msb(longint'(w));
    mantissa = shift_floor(w, 23 - e);
    r0 = seed(int'(seed_index(mantissa)));
    d = (longint'(1) << 36) - mantissa * r0;
    r1 = (r0 <<< 11) + ((r0 * d) >>> 25);

    su = sat_shift(u, 22 - e);
    sv = sat_shift(v, 22 - e);
    pu = mul_floor(su, r1, 24);
    pv = mul_floor(sv, r1, 24);
    return 1'b1;
  endfunction

  static function longint mul_floor(longint a, longint b, int shift);
    return (a * b) >>> shift;
  endfunction

  // sat33(floor(value * 2^shift)), saturating before a left shift can overflow
  static function longint sat_shift(longint value, int shift);
    if (shift > 0 && (value >= (longint'(1) << (33 - shift)) || value < -(longint'(1) << (33 - shift))))
      return value < 0 ? -64'sh1_0000_0000 : 64'sh0_FFFF_FFFF;
    return sat33(shift_floor(value, shift));
  endfunction

  // ------------------------------------------------------------------
  // Sparse mesh

  // Point column or row of destination offset t, its weight and log2 spacing
  static function void mesh_cell(afl_slot_geom geom, bit nonfixed, int t, bit vertical,
                                 output int index, output int weight, output int log2_space);
    int regions = nonfixed ? int'(vertical ? geom.ver_region_num : geom.hor_region_num) + 1 : 1;
    int first_point = 0;
    int start = 0;
    for (int r = 0; r < regions; r++) begin
      int size = vertical ? geom.region_height[r] : geom.region_width[r];
      int space = vertical ? geom.log2_ver_space[r] : geom.log2_hor_space[r];
      int cells = (size + (1 << space) - 1) >> space;
      if (t < start + size || r == regions - 1 || !nonfixed) begin
        index = first_point + ((t - start) >> space);
        weight = (t - start) & ((1 << space) - 1);
        log2_space = space;
        return;
      end
      first_point += cells;
      start += size;
    end
  endfunction

  static function longint mesh_blend(longint p00, longint p10, longint p01, longint p11, int a,
                                     int b, int sx, int ty);
    longint q = (p00 * ((1 << sx) - a) + p10 * a) * ((1 << ty) - b) +
        (p01 * ((1 << sx) - a) + p11 * a) * b;
    return sat_shift(q, 2 - sx - ty);
  endfunction

  static function longint mesh_value(afl_slot_geom geom, int i, int j, bit y_value);
    int index = j * int'(geom.mesh_pad) + i;
    if (index < 0 || index >= geom.mesh_x.size()) return 0;
    return longint'(y_value ? geom.mesh_y[index] : geom.mesh_x[index]);
  endfunction

  // Mesh points come from the slot's own arrays, which load() put in memory
  static function void mesh_position(afl_slot_cfg slot, int x, int y, output longint pu,
                                     output longint pv);
    afl_slot_geom geom = slot.geom;
    int i;
    int j;
    int a;
    int b;
    int sx;
    int ty;
    mesh_cell(geom, geom.nonfixed_patch, x - int'(slot.dst_left), 1'b0, i, a, sx);
    mesh_cell(geom, geom.nonfixed_patch, y - int'(slot.dst_top), 1'b1, j, b, ty);
    pu = mesh_blend(
        mesh_value(
            geom, i, j, 0
        ),
        mesh_value(
            geom, i + 1, j, 0
        ),
        mesh_value(
            geom, i, j + 1, 0
        ),
        mesh_value(
            geom, i + 1, j + 1, 0
        ),
        a,
        b,
        sx,
        ty
    );
    pv = mesh_blend(
        mesh_value(
            geom, i, j, 1
        ),
        mesh_value(
            geom, i + 1, j, 1
        ),
        mesh_value(
            geom, i, j + 1, 1
        ),
        mesh_value(
            geom, i + 1, j + 1, 1
        ),
        a,
        b,
        sx,
        ty
    );
  endfunction

endclass
