// YUV source formats, their slot fields, and unpack with chroma upsampling

// Chroma subsampling of a format
localparam int unsigned YUV_444 = 0;
localparam int unsigned YUV_422 = 1;
localparam int unsigned YUV_420 = 2;

class afl_yuv_format;

  // Rows of the format table: first codes of the 4:4:4, 4:2:2 and 4:2:0 variants
  static function bit lookup(bit [9:0] format, output int unsigned depth, output bit planar,
                             output int unsigned subsampling);
    int codes[8][3] = '{
        '{61, 63, 67},
        '{69, 70, 72},
        '{75, 77, 81},
        '{83, 84, 86},
        '{92, 94, 98},
        '{100, 101, 103},
        '{116, 117, 118},
        '{126, 128, 125}
    };
    int unsigned depths[8] = '{8, 8, 10, 10, 12, 12, 16, 16};
    for (int unsigned row = 0; row < 8; row++)
    for (int unsigned variant = 0; variant < 3; variant++)
    if (codes[row][variant] == int'(format)) begin
      depth = depths[row];
      planar = row[0];
      subsampling = variant;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  static function bit is_yuv(bit [9:0] format);
    int unsigned depth;
    bit planar;
    int unsigned subsampling;
    return lookup(format, depth, planar, subsampling);
  endfunction

  static function bit [9:0] code(int unsigned depth, bit planar, int unsigned subsampling);
    int codes[8][3] = '{
        '{61, 63, 67},
        '{69, 70, 72},
        '{75, 77, 81},
        '{83, 84, 86},
        '{92, 94, 98},
        '{100, 101, 103},
        '{116, 117, 118},
        '{126, 128, 125}
    };
    int unsigned row = (depth == 8 ? 0 : depth == 10 ? 2 : depth == 12 ? 4 : 6) + planar;
    return 10'(codes[row][subsampling]);
  endfunction

  static function int unsigned depth(bit [9:0] format);
    int unsigned bits;
    bit planar;
    int unsigned subsampling;
    void'(lookup(format, bits, planar, subsampling));
    return bits;
  endfunction

  static function bit planar(bit [9:0] format);
    int unsigned bits;
    bit is_planar;
    int unsigned subsampling;
    void'(lookup(format, bits, is_planar, subsampling));
    return is_planar;
  endfunction

  static function int unsigned subsampling(bit [9:0] format);
    int unsigned bits;
    bit is_planar;
    int unsigned variant;
    void'(lookup(format, bits, is_planar, variant));
    return variant;
  endfunction

  static function int unsigned sample_bytes(bit [9:0] format);
    return depth(format) == 8 ? 1 : 2;
  endfunction

  static function int unsigned plane_count(bit [9:0] format);
    return planar(format) ? 3 : 2;
  endfunction

  // Bytes of one row of plane p for a padded width of `width` samples
  static function int unsigned row_bytes(bit [9:0] format, int unsigned plane, int unsigned width);
    int unsigned bytes = sample_bytes(format);
    return (plane == 0 || planar(format)) ? width * bytes : 2 * width * bytes;
  endfunction

  // Chroma plane size for a luma size
  static function int unsigned chroma_width(bit [9:0] format, int unsigned width);
    return subsampling(format) == YUV_444 ? width : (width + 1) / 2;
  endfunction

  static function int unsigned chroma_height(bit [9:0] format, int unsigned height);
    return subsampling(format) == YUV_420 ? (height + 1) / 2 : height;
  endfunction

  // The n-bit value of a sample as it sits in memory
  static function int unsigned value(bit [9:0] format, bit [15:0] word);
    int unsigned bits = depth(format);
    if (bits == 8) return word[7:0];
    if (bits == 16) return word;
    if (planar(format)) return bits == 10 ? word[9:0] : word[11:0];
    return bits == 10 ? word[15:6] : word[15:4];
  endfunction

  // Memory word of an n-bit value; the ignored bits get `filler`
  static function bit [15:0] word(bit [9:0] format, int unsigned sample, bit [15:0] filler);
    int unsigned bits = depth(format);
    if (bits == 8) return {8'h00, 8'(sample)};
    if (bits == 16) return 16'(sample);
    if (planar(format))
      return bits == 10 ? {filler[15:10], 10'(sample)} : {filler[15:12], 12'(sample)};
    return bits == 10 ? {10'(sample), filler[5:0]} : {12'(sample), filler[3:0]};
  endfunction

  // ffmpeg's name for the layout
  static function string ffmpeg_name(bit [9:0] format);
    string semi[3] = '{"nv24", "nv16", "nv12"};
    string planar_names[3] = '{"yuv444p", "yuv422p", "yuv420p"};
    string semi_wide[3] = '{"p4", "p2", "p0"};
    int unsigned bits = depth(format);
    int unsigned variant = subsampling(format);
    if (bits == 8) return planar(format) ? planar_names[variant] : semi[variant];
    if (planar(format)) return $sformatf("%s%0dle", planar_names[variant], bits);
    return $sformatf("%s%0dle", semi_wide[variant], bits);
  endfunction

endclass

// Per-slot fields of the chroma upsampler
class afl_slot_yuv;

  bit [1:0] siting_x;
  bit [1:0] siting_y;
  bit [1:0] length_x = 2'd1;
  bit [1:0] length_y = 2'd1;
  bit coeff_override;
  bit output_clamp_mode;
  bit clamp_8bit;
  bit [15:0] coeff[4][5];

  function void pack(ref bit [7:0] image[], input int unsigned base);
    afl_desc_bits::put(image, base + D_SLOT_SLOTCHROMALOCHORIZ, D_SLOT_SLOTCHROMALOCHORIZ_LSB, 2,
                       siting_x);
    afl_desc_bits::put(image, base + D_SLOT_SLOTCHROMALOCVERT, D_SLOT_SLOTCHROMALOCVERT_LSB, 2,
                       siting_y);
    afl_desc_bits::put(image, base + D_SLOT_CHROMAUPLENGTHX, D_SLOT_CHROMAUPLENGTHX_LSB, 2,
                       length_x);
    afl_desc_bits::put(image, base + D_SLOT_CHROMAUPLENGTHY, D_SLOT_CHROMAUPLENGTHY_LSB, 2,
                       length_y);
    afl_desc_bits::put(image, base + D_SLOT_CUPSCOEFFOVERRIDE, D_SLOT_CUPSCOEFFOVERRIDE_LSB, 1,
                       coeff_override);
    afl_desc_bits::put(image, base + D_SLOT_CUPSOUTPUTCLAMPMODE, D_SLOT_CUPSOUTPUTCLAMPMODE_LSB, 1,
                       output_clamp_mode);
    afl_desc_bits::put(image, base + D_SLOT_CUPS8BCLAMP, D_SLOT_CUPS8BCLAMP_LSB, 1, clamp_8bit);
    for (int unsigned p = 0; p < 4; p++)
    for (int unsigned k = 0; k < 5; k++)
    afl_desc_bits::put(image, base + D_SLOT_CUPSFILTERCOEFF + 2 * (5 * p + k), 0, 16, coeff[p][k]);
  endfunction

  function void unpack(ref bit [7:0] image[], input int unsigned base);
    siting_x = 2'(afl_desc_bits::get(image, base + D_SLOT_SLOTCHROMALOCHORIZ,
                                     D_SLOT_SLOTCHROMALOCHORIZ_LSB, 2));
    siting_y = 2'(afl_desc_bits::get(image, base + D_SLOT_SLOTCHROMALOCVERT,
                                     D_SLOT_SLOTCHROMALOCVERT_LSB, 2));
    length_x =
        2'(afl_desc_bits::get(image, base + D_SLOT_CHROMAUPLENGTHX, D_SLOT_CHROMAUPLENGTHX_LSB, 2));
    length_y =
        2'(afl_desc_bits::get(image, base + D_SLOT_CHROMAUPLENGTHY, D_SLOT_CHROMAUPLENGTHY_LSB, 2));
    coeff_override = 1'(afl_desc_bits::get(image, base + D_SLOT_CUPSCOEFFOVERRIDE,
                                           D_SLOT_CUPSCOEFFOVERRIDE_LSB, 1));
    output_clamp_mode = 1'(afl_desc_bits::get(image, base + D_SLOT_CUPSOUTPUTCLAMPMODE,
                                              D_SLOT_CUPSOUTPUTCLAMPMODE_LSB, 1));
    clamp_8bit =
        1'(afl_desc_bits::get(image, base + D_SLOT_CUPS8BCLAMP, D_SLOT_CUPS8BCLAMP_LSB, 1));
    for (int unsigned p = 0; p < 4; p++)
    for (int unsigned k = 0; k < 5; k++)
    coeff[p][k] =
        16'(afl_desc_bits::get(image, base + D_SLOT_CUPSFILTERCOEFF + 2 * (5 * p + k), 0, 16));
  endfunction

endclass

// Unpack of YUV slots: widening, chroma upsampling, clamps
class afl_ref_yuv;

  static
  int
  default_coeff[4][5] = '{
      '{0, 0, 256, 0, 0},
      '{0, -16, 216, 64, -8},
      '{-16, 144, 144, -16, 0},
      '{-8, 64, 216, -16, 0}
  };

  static function int floor_shift(int value, int shift);
    return value >>> shift;
  endfunction

  static function bit [15:0] read16(afl_image image, afl_addr_t address);
    return {image.read(afl_addr_t'(address + 1)), image.read(address)};
  endfunction

  // Widened sample of plane p at (column, row); component 0 is U and 1 is V in chroma planes
  static function int sample (afl_image image, afl_slot_cfg slot, int unsigned plane,
                              int unsigned column, int unsigned row, int unsigned component);
    bit [9:0] format = slot.format;
    int unsigned bytes = afl_yuv_format::sample_bytes(format);
    int unsigned bits = afl_yuv_format::depth(format);
    int unsigned index = plane;
    afl_addr_t address;
    bit [15:0] word;
    bit replicate = slot.bit_pad_mode == 2'd2;
    if (plane != 0 && afl_yuv_format::planar(format)) index = 1 + component;
    address = afl_addr_t'(slot.plane_addr[index] + longint'(row) * slot.plane_pitch[index] +
                          longint'(column) * bytes * ((plane != 0 && !afl_yuv_format::planar(format)
        ) ? 2 : 1));
    if (plane != 0 && !afl_yuv_format::planar(format))
      address = afl_addr_t'(address + component * bytes);
    word = bytes == 1 ? {8'h00, image.read(address)} : read16(image, address);
    return int'(afl_ref_model::widen(afl_yuv_format::value(format, word), bits, replicate));
  endfunction

  // Taps and weights of one subsampled axis for luma position `position`
  static function void taps(afl_slot_yuv yuv, bit [1:0] siting, bit [1:0] length, int position,
                            output int first, output int weights[5], output int count);
    int q = 2 * position - int'(siting);
    int phase = q & 3;
    if (length == 2'd2) begin
      first = floor_shift(q + 2, 2) - 2;
      count = 5;
      for (int k = 0; k < 5; k++)
      weights[k] = yuv.coeff_override ? int'(signed'(yuv.coeff[phase][k][9:0])) :
          default_coeff[phase][k];
    end else begin
      first = floor_shift(q, 2);
      count = 2;
      weights[0] = 256 - 64 * phase;
      weights[1] = 64 * phase;
      for (int k = 2; k < 5; k++) weights[k] = 0;
    end
  endfunction

  static function int clamp_index(int index, int low, int high);
    if (index < low) return low;
    if (index > high) return high;
    return index;
  endfunction

  // One upsampled chroma component at luma (column, row)
  static function int chroma(afl_image image, afl_slot_cfg slot, int column, int row,
                             int unsigned component);
    afl_slot_yuv yuv = slot.yuv;
    int unsigned variant = afl_yuv_format::subsampling(slot.format);
    bit across = variant != YUV_444;
    bit down = variant == YUV_420;
    int left = int'(slot.src_left >> 16);
    int right = int'((slot.src_right + 65535) >> 16) - 1;
    int top = int'(slot.src_top >> 16);
    int bottom = int'((slot.src_bottom + 65535) >> 16) - 1;
    int first_column;
    int first_row;
    int column_weights[5];
    int row_weights[5];
    int column_count;
    int row_count;
    longint total;
    longint vertical;
    if (across) begin
      left  = left >> 1;
      right = right >> 1;
    end
    if (down) begin
      top = top >> 1;
      bottom = bottom >> 1;
    end
    if (across)
      taps(yuv, yuv.siting_x, yuv.length_x, column, first_column, column_weights, column_count);
    else begin
      first_column = column;
      column_count = 1;
    end
    if (down) taps(yuv, yuv.siting_y, yuv.length_y, row, first_row, row_weights, row_count);
    else begin
      first_row = row;
      row_count = 1;
    end

    // vertical first, each column's sum rounded and saturated, then horizontal
    total = 0;
    for (int i = 0; i < column_count; i++) begin
      int unsigned t = clamp_index(first_column + i, left, right);
      if (down) begin
        vertical = 0;
        for (int k = 0; k < row_count; k++)
        vertical += longint'(row_weights[k]) * sample (
            image, slot, 1, t, clamp_index(first_row + k, top, bottom), component
        );
        vertical = (vertical + 128) >>> 8;
        if (vertical > 524287) vertical = 524287;
        if (vertical < -524288) vertical = -524288;
      end else begin
        vertical = sample (image, slot, 1, t, clamp_index(first_row, top, bottom), component);
      end
      if (!across) return int'(vertical);
      total += longint'(column_weights[i]) * vertical;
    end
    return int'((total + 128) >>> 8);
  endfunction

  // Output clamp and the 8-bit reduction
  static function int finish(afl_slot_yuv yuv, int value);
    int low = yuv.output_clamp_mode ? 0 : -98303;
    int high = yuv.output_clamp_mode ? 65535 : 163837;
    int reduced;
    if (value < low) value = low;
    if (value > high) value = high;
    if (!yuv.clamp_8bit) return value;
    reduced = ((value + 128) >>> 8) <<< 8;
    if (reduced > high) reduced -= 256;
    if (reduced < low) reduced += 256;
    return reduced;
  endfunction

  // The 4:4:4 pixel of a YUV slot at luma (column, row): R = V, G = Y, B = U, A = 65535
  static function void unpack(afl_image image, afl_slot_cfg slot, int column, int row,
                              output afl_codes_t pixel);
    pixel[1] = finish(slot.yuv, sample (image, slot, 0, column, row, 0));
    pixel[2] = finish(slot.yuv, chroma(image, slot, column, row, 0));
    pixel[0] = finish(slot.yuv, chroma(image, slot, column, row, 1));
    pixel[3] = 65535;
  endfunction

endclass
