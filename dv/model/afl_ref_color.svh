// Colour stages of the reference model, per pixel, and the job's curve tables

// Curve tables of a job in memory and their read guards
class afl_color_tables;

  static function bit uses_fitp(afl_job job);
    foreach (job.slots[s]) if (job.slots[s].enable && job.slots[s].color.fitp_lut_en) return 1'b1;
    return 1'b0;
  endfunction

  static function bit uses_bitp(afl_job job);
    foreach (job.slots[s]) if (job.slots[s].enable && job.slots[s].color.bitp_lut_en) return 1'b1;
    return 1'b0;
  endfunction

  static function void load(afl_job job, afl_image image);
    job.color.load(image, uses_fitp(job), uses_bitp(job));
    foreach (job.slots[s]) if (job.slots[s].enable) job.slots[s].color.load(image);
  endfunction

  static function void add_guards(afl_job job, afl_axi_mem mem);
    job.color.add_guards(mem, job.name, uses_fitp(job), uses_bitp(job));
    foreach (job.slots[s])
    if (job.slots[s].enable) job.slots[s].color.add_guards(mem, $sformatf("%s slot %0d", job.name, s));
  endfunction

endclass

class afl_ref_color;

  // {NaN, -Inf, +Inf} of the colour stages over the last job
  bit [2:0] warn_fitp_csc0;
  bit [2:0] warn_bitp_csc1;
  bit [2:0] warn_ocsc0;
  bit [2:0] warn_output;
  afl_job job;

  static bit [15:0] code_cache[int];

  function void start_job(afl_job job);
    this.job = job;
    warn_fitp_csc0 = 3'b000;
    warn_bitp_csc1 = 3'b000;
    warn_ocsc0 = 3'b000;
    warn_output = 3'b000;
  endfunction

  static function bit [2:0] flags(bit [15:0] h);
    if (afl_fp16::is_nan(h)) return 3'b100;
    if (afl_fp16::is_inf(h)) return h[15] ? 3'b010 : 3'b001;
    return 3'b000;
  endfunction

  // ------------------------------------------------------------------
  // Conversions

  // F(v) = RNE(v / 65535) as FP16 for any signed code
  static function bit [15:0] from_code(int code);
    bit [15:0] half;
    if (code_cache.exists(code)) return code_cache[code];
    half = afl_fp16::round_ratio(longint'(code < 0 ? -code : code), 65535);
    if (code < 0) half[15] = 1'b1;
    code_cache[code] = half;
    return half;
  endfunction

  static function int saturate20(longint value);
    if (value > 524287) return 524287;
    if (value < -524288) return -524288;
    return int'(value);
  endfunction

  static function int msb128(bit [127:0] value);
    for (int i = 127; i >= 0; i--) if (value[i]) return i;
    return -1;
  endfunction

  // RNE of sign * magnitude * 2^scale for a magnitude of up to 128 bits
  static function bit [15:0] round_wide(bit sign, bit [127:0] magnitude, int scale);
    int top = msb128(magnitude);
    int drop;
    bit sticky;
    bit [127:0] kept;
    if (top < 0) return 16'h0000;
    if (top <= 60) return afl_fp16::round_scaled(sign, longint'(magnitude[63:0]), scale);

    // keep 61 bits and fold the rest into a sticky bit
    drop = top - 60;
    kept = magnitude >> drop;
    sticky = (magnitude & ((128'd1 << drop) - 1)) != 0;
    return afl_fp16::round_scaled(sign, longint'(kept[63:0]) | longint'(sticky), scale + drop);
  endfunction

  // ------------------------------------------------------------------
  // Matrices

  static function int fixed_matrix(int matrix[12], int row, int inputs[3]);
    longint sum = longint'(matrix[4*row+3]) * 65536;
    for (int j = 0; j < 3; j++) sum += longint'(matrix[4*row+j]) * longint'(inputs[j]);
    return saturate20((sum + 32768) >>> 16);
  endfunction

  // Exact sum in units of 2^-40, one rounding, the blender's special-value rules
  static function bit [15:0] half_matrix(int matrix[12], int row, bit [15:0] inputs[3]);
    bit positive_inf = 1'b0;
    bit negative_inf = 1'b0;
    bit signed [127:0] sum = 128'(signed'(longint'(matrix[4*row+3]))) <<< 24;
    bit signed [127:0] term;
    bit sign;
    longint unsigned significand;
    int exponent;
    for (int j = 0; j < 3; j++) begin
      int coefficient = matrix[4*row+j];
      if (afl_fp16::is_nan(inputs[j])) return 16'h7E00;
      if (afl_fp16::is_inf(inputs[j])) begin
        if (coefficient == 0) return 16'h7E00;
        if (inputs[j][15] ^ (coefficient < 0)) negative_inf = 1'b1;
        else positive_inf = 1'b1;
        continue;
      end
      afl_fp16::decode(inputs[j], sign, significand, exponent);
      term = 128'(signed'(longint'(coefficient))) * 128'(signed'(significand));
      term = term <<< (exponent + 24);
      sum += sign ? -term : term;
    end
    if (positive_inf && negative_inf) return 16'h7E00;
    if (positive_inf) return 16'h7C00;
    if (negative_inf) return 16'hFC00;
    if (sum < 0) return round_wide(1'b1, 128'(-sum), -40);
    return round_wide(1'b0, 128'(sum), -40);
  endfunction

  // ------------------------------------------------------------------
  // Segmented LUT lane

  static function void segment_index(afl_curve curve, int unsigned channel, int unsigned segment,
                                     int unsigned position, output int unsigned index,
                                     output int unsigned fraction);
    int unsigned base = 0;
    int unsigned scaled;
    for (int unsigned k = 0; k < segment; k++) base += 1 << curve.lns[channel][k];
    scaled = position << curve.lns[channel][segment];
    index = base + (scaled >> 12);
    fraction = scaled & 12'hFFF;
  endfunction

  // Entry at index with interpolation; FP16 results are bit patterns
  static function int entry_value(afl_curve curve, int unsigned channel, int unsigned index,
                                  int unsigned fraction, int unsigned valid, bit interp,
                                  bit half, bit negate);
    int unsigned intervals = curve.size - 1;
    int unsigned last = (valid == 0 || valid - 1 > intervals) ? intervals : valid - 1;
    bit [15:0] first = curve.value[channel][index > last ? last : index];
    bit [15:0] next = curve.value[channel][index + 1 > last ? last : index + 1];
    int result;
    bit [15:0] half_result;
    longint first_scaled;
    longint next_scaled;
    longint blend;
    if (!half) begin
      result = int'(first);
      if (interp && fraction != 0)
        result = int'(first) + ((int'(next) - int'(first)) * int'(fraction) + 2048 >>> 12);
      return negate ? -result : result;
    end
    half_result = first;
    if (interp && fraction != 0 && !afl_fp16::is_nan(first) && !afl_fp16::is_inf(first) &&
        !afl_fp16::is_nan(next) && !afl_fp16::is_inf(next)) begin
      first_scaled = scaled_half(first);
      next_scaled = scaled_half(next);
      blend = 4096 * first_scaled + (next_scaled - first_scaled) * longint'(fraction);
      half_result = blend < 0 ? afl_fp16::round_scaled(1'b1, longint'(-blend), -36) :
          afl_fp16::round_scaled(1'b0, longint'(blend), -36);
    end
    if (negate) half_result[15] = ~half_result[15];
    return int'(half_result);
  endfunction

  // Exact value of a finite FP16 times 2^24
  static function longint scaled_half(bit [15:0] h);
    bit sign;
    longint unsigned significand;
    int exponent;
    longint value;
    afl_fp16::decode(h, sign, significand, exponent);
    value = longint'(significand << (exponent + 24));
    return sign ? -value : value;
  endfunction

  // Lookup with a code address from fixed-point v
  static function int code_lookup(afl_curve curve, int unsigned channel, int value,
                                  int unsigned valid, bit interp, bit mirror, bit half,
                                  bit direct = 1'b0, bit direct_round = 1'b0);
    bit negate = value < 0 && mirror;
    int magnitude = value >= 0 ? value : (mirror ? -value : 0);
    int unsigned index;
    int unsigned fraction;
    if (magnitude >= 65536) begin
      index = curve.size - 1;
      fraction = 0;
    end else if (direct) begin
      index = (magnitude + (direct_round ? 128 : 0)) >> 8;
      fraction = 0;
    end else begin
      segment_index(curve, channel, magnitude >> 12, magnitude & 12'hFFF, index, fraction);
    end
    return entry_value(curve, channel, index, fraction, valid, interp, half, negate);
  endfunction

  // Lookup with a light address from FP16 x and normalization factor F
  static function int light_lookup(afl_curve curve, int unsigned channel, bit [15:0] x,
                                   bit [31:0] norm, int unsigned valid, bit interp, bit mirror,
                                   bit half, bit direct = 1'b0, bit direct_round = 1'b0);
    bit negate = 1'b0;
    bit at_end = 1'b0;
    bit [15:0] magnitude = x;
    bit sign;
    longint unsigned significand;
    int exponent;
    longint unsigned product;
    int top;
    int unsigned index;
    int unsigned fraction;
    if (afl_fp16::is_nan(x)) magnitude = 16'h0000;
    else if (x[15]) begin
      magnitude = mirror ? {1'b0, x[14:0]} : 16'h0000;
      negate = mirror;
    end
    if (afl_fp16::is_inf(magnitude)) at_end = 1'b1;
    else begin
      afl_fp16::decode(magnitude, sign, significand, exponent);
      product = significand * longint'(norm);
      product = exponent >= 0 ? product << exponent : product >> (-exponent);
      if (product >= 64'h1_0000_0000) at_end = 1'b1;
    end
    if (at_end) begin
      index = curve.size - 1;
      fraction = 0;
    end else if (direct) begin
      index = int'((product + (direct_round ? 64'd32768 : 64'd0)) >> 24);
      fraction = 0;
    end else if (product < 64'h2_0000) begin
      segment_index(curve, channel, 0, int'((product >> 5) & 12'hFFF), index, fraction);
    end else begin
      top = afl_fp16::msb(product);
      segment_index(curve, channel, top - 16, int'((product >> (top - 12)) & 12'hFFF), index,
                    fraction);
    end
    return entry_value(curve, channel, index, fraction, valid, interp, half, negate);
  endfunction

  // ------------------------------------------------------------------
  // Tone map

  static function int ratio(int numerator, int denominator);
    return int'((longint'(numerator) * 65536) / longint'(denominator));
  endfunction

  static function longint region_factor(int r, bit [8:0] weight0, bit [8:0] weight1,
                                        bit [7:0] threshold);
    longint above = longint'(r) - 256 * longint'(threshold);
    if (above < 0) above = 0;
    return (longint'(weight0) * r + longint'(weight1) * above + 128) >>> 8;
  endfunction

  static function longint blend_factor(longint low, longint high, int x, int start, int stop);
    longint span = stop - start;
    longint weight = (longint'(x - start) * ((64'd1 << 24) / span)) >>> 8;
    return low + (((high - low) * weight + 32768) >>> 16);
  endfunction

  static function void tone_map(afl_slot_color color, ref int value[3]);
    int t = value[1] < 0 ? 0 : (value[1] > 65535 ? 65535 : value[1]);
    int tone = code_lookup(color.tone, 1, value[1], color.tone_valid, color.tone_interp, 1'b0,
                           1'b0);
    int lower = t < tone ? t : tone;
    int upper = t < tone ? tone : t;
    int r;
    int x = t >> 2;
    longint factor[3];
    longint g;
    case (color.cc_mode)
      2'd0: r = upper == 0 ? 65536 : ratio(lower, upper);
      2'd1: r = upper == 0 ? 65536 : ratio(tone, upper);
      2'd2: begin
        if (t == 0) r = tone == 0 ? 65536 : 131071;
        else begin
          r = ratio(tone, t);
          if (r > 131071) r = 131071;
        end
      end
      default: r = 65536;
    endcase
    for (int i = 0; i < 3; i++)
    factor[i] = region_factor(r, color.cc_weight0[i], color.cc_weight1[i], color.cc_threshold[i]);
    if (x <= int'(color.lt_end)) g = factor[0];
    else if (x < int'(color.mt_start))
      g = blend_factor(factor[0], factor[1], x, int'(color.lt_end), int'(color.mt_start));
    else if (x <= int'(color.mt_end)) g = factor[1];
    else if (x < int'(color.ht_start))
      g = blend_factor(factor[1], factor[2], x, int'(color.mt_end), int'(color.ht_start));
    else g = factor[2];
    value[1] = tone;
    value[0] = saturate20((longint'(value[0]) * g + 32768) >>> 16);
    value[2] = saturate20((longint'(value[2]) * g + 32768) >>> 16);
  endfunction

  // ------------------------------------------------------------------
  // Input colour of one source pixel

  function void handle(ref bit [15:0] value[3], input bit [1:0] mode, ref bit [2:0] warn);
    for (int c = 0; c < 3; c++) begin
      warn |= flags(value[c]);
      value[c] = afl_fp16::special(value[c], mode);
    end
  endfunction

  function void in_color(afl_slot_cfg slot, afl_codes_t codes, output afl_rgba_t pixel);
    afl_slot_color color = slot.color;
    bit is_half = slot.format == FMT_RGBA16F;
    int fixed[3];
    int result[3];
    bit [15:0] half[3];
    for (int c = 0; c < 3; c++) fixed[c] = codes[c];
    for (int c = 0; c < 3; c++) half[c] = 16'(codes[c]);
    pixel[3] = is_half ? 16'(codes[3]) : from_code(codes[3]);

    // fixed-point front
    if (!is_half) begin
      if (color.fmt_mat_en) begin
        for (int c = 0; c < 3; c++) result[c] = fixed_matrix(color.fmt_mat, c, fixed);
        fixed = result;
      end
      if (color.eotf_en) begin
        for (int c = 0; c < 3; c++)
        half[c] = 16'(code_lookup(color.eotf, c, fixed[c], color.eotf_valid, color.eotf_interp,
                                  color.eotf_mirror, 1'b1, color.eotf_lut_mode == 2'd1,
                                  color.eotf_direct_round));
        is_half = 1'b1;
      end
      if (!is_half) for (int c = 0; c < 3; c++) half[c] = from_code(fixed[c]);
    end

    // RGB to LMS and PQ
    if (color.fitp_csc0_en) begin
      bit [15:0] lms[3];
      for (int c = 0; c < 3; c++) lms[c] = half_matrix(color.fitp_csc0, c, half);
      handle(lms, slot.fp16_mode, warn_fitp_csc0);
      half = lms;
    end
    is_half = 1'b1;
    if (color.fitp_lut_en) begin
      for (int c = 0; c < 3; c++)
      fixed[c] = light_lookup(job.color.fitp, c, half[c], color.fitp_fp_norm, CURVE_ENTRIES,
                              color.fitp_interp, color.fitp_mirror, 1'b0);
      is_half = 1'b0;
    end

    // ICtCp, tone map and back
    if (!is_half) begin
      if (color.fitp_csc1_en) begin
        for (int c = 0; c < 3; c++) result[c] = fixed_matrix(color.fitp_csc1, c, fixed);
        fixed = result;
      end
      if (color.tone_map_en) tone_map(color, fixed);
      if (color.bitp_csc0_en) begin
        for (int c = 0; c < 3; c++) result[c] = fixed_matrix(color.bitp_csc0, c, fixed);
        fixed = result;
      end
      if (color.bitp_lut_en)
        for (int c = 0; c < 3; c++)
        half[c] = 16'(code_lookup(job.color.bitp, c, fixed[c], CURVE_ENTRIES, color.bitp_interp,
                                  color.bitp_mirror, 1'b1));
      else for (int c = 0; c < 3; c++) half[c] = from_code(fixed[c]);
    end

    // LMS to RGB
    if (color.bitp_csc1_en) begin
      bit [15:0] rgb[3];
      for (int c = 0; c < 3; c++) rgb[c] = half_matrix(color.bitp_csc1, c, half);
      handle(rgb, slot.fp16_mode, warn_bitp_csc1);
      half = rgb;
    end
    for (int c = 0; c < 3; c++) pixel[c] = half[c];
  endfunction

  // ------------------------------------------------------------------
  // Output colour and formatter

  // Clamp with -0 equal to +0 and NaN passed
  static function bit [15:0] clamp_half(bit [15:0] value, bit [15:0] low, bit [15:0] high);
    real number;
    if (afl_fp16::is_nan(value)) return value;
    number = afl_color_math::from_half(value);
    if (number > afl_color_math::from_half(high)) value = high;
    number = afl_color_math::from_half(value);
    if (number < afl_color_math::from_half(low)) value = low;
    return value;
  endfunction

  // n-bit code of a fixed-point value
  static function int unsigned fixed_code(int value, int unsigned bits, bit [1:0] mode);
    longint unsigned top = (64'd1 << bits) - 1;
    longint unsigned product;
    longint unsigned whole;
    longint unsigned rest;
    if (value < 0) value = 0;
    if (value > 65535) value = 65535;
    product = longint'(value) * top;
    whole = product / 65535;
    rest = product % 65535;
    case (mode)
      2'd1: if (2 * rest >= 65535) whole++;
      2'd2: if (2 * rest > 65535 || (2 * rest == 65535 && whole[0])) whole++;
      default: ;
    endcase
    return int'(whole);
  endfunction

  // Output stages, clamps and formatting of one drained pixel
  function void out_pixel(afl_ref_model model, afl_job job, afl_rgba_t pixel,
                          output bit [7:0] bytes[8], output bit [7:0] alpha_lanes);
    afl_out_color color = job.color;
    bit [15:0] half[3];
    int fixed[3];
    int result[3];
    bit is_fixed = 1'b0;
    bit [31:0] word;
    for (int c = 0; c < 3; c++) half[c] = pixel[c];

    // OCSC0, OETF, OCSC1 up to the selected stage
    if (color.ocsc0_en) begin
      bit [15:0] mixed[3];
      for (int c = 0; c < 3; c++) mixed[c] = half_matrix(color.ocsc0, c, half);
      handle(mixed, job.out_fp16_mode, warn_ocsc0);
      half = mixed;
    end
    if (color.source != OUTHUB_OCSC0 && color.oetf_en) begin
      for (int c = 0; c < 3; c++) begin
        bit [15:0] x = half[c];
        if (!afl_fp16::is_nan(x) && !afl_fp16::is_inf(x) &&
            afl_color_math::abs_below(x, color.oetf_noise_threshold))
          x = 16'h0000;
        fixed[c] = light_lookup(color.oetf, c, x, color.oetf_fp_norm, CURVE_ENTRIES,
                                color.oetf_interp, color.oetf_mirror, 1'b0,
                                color.oetf_lut_mode == 2'd1, color.oetf_direct_round);
      end
      is_fixed = 1'b1;
      if (color.source == OUTHUB_OCSC1 && color.ocsc1_en) begin
        for (int c = 0; c < 3; c++) result[c] = fixed_matrix(color.ocsc1, c, fixed);
        fixed = result;
      end
    end

    // clamps
    if (color.clamp_en)
      for (int c = 0; c < 3; c++) begin
        if (is_fixed) begin
          if (fixed[c] > int'(color.clamp_max[c])) fixed[c] = int'(color.clamp_max[c]);
          if (fixed[c] < int'(color.clamp_min[c])) fixed[c] = int'(color.clamp_min[c]);
        end else if (job.out_format == FMT_RGBA16F) begin
          half[c] = clamp_half(half[c], color.clamp_min[c], color.clamp_max[c]);
        end else begin
          half[c] = clamp_half(half[c], from_code(int'(color.clamp_min[c])),
                               from_code(int'(color.clamp_max[c])));
        end
      end

    // FP16 at the formatter goes through the model's own formatter
    if (!is_fixed) begin
      afl_rgba_t formatted = '{half[0], half[1], half[2], pixel[3]};
      if (job.out_format == FMT_RGBA16F)
        for (int c = 0; c < 4; c++)
        if (c < 3 || job.alpha_fill_mode != FILL_DESTINATION) warn_output |= flags(formatted[c]);
      model.format_pixel(job, formatted, bytes, alpha_lanes);
      return;
    end

    alpha_lanes = 8'h00;
    foreach (bytes[i]) bytes[i] = 8'h00;
    if (format_is_argb8(job.out_format)) begin
      for (int c = 0; c < 3; c++)
      bytes[argb8_lane(job.out_format, c)] = 8'(fixed_code(fixed[c], 8, job.round_mode));
      bytes[argb8_lane(job.out_format, 3)] = 8'(afl_fp16::to_code(pixel[3], 8, job.round_mode));
      alpha_lanes[argb8_lane(job.out_format, 3)] = 1'b1;
    end else if (job.out_format == FMT_A2R10G10B10) begin
      word = {
        2'(afl_fp16::to_code(pixel[3], 2, job.round_mode)),
        10'(fixed_code(fixed[0], 10, job.round_mode)),
        10'(fixed_code(fixed[1], 10, job.round_mode)),
        10'(fixed_code(fixed[2], 10, job.round_mode))
      };
      for (int i = 0; i < 4; i++) bytes[i] = word[8*i+:8];
      alpha_lanes[3] = 1'b1;
    end else begin
      model.unsupported++;
    end
  endfunction

endclass
