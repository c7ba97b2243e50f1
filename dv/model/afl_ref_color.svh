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
    if (job.slots[s].enable)
      job.slots[s].color.add_guards(mem, $sformatf("%s slot %0d", job.name, s));
  endfunction

endclass

// Results of a curve lookup
typedef enum int {
  CURVE_P,
  CURVE_CODE,
  CURVE_FP32
} afl_curve_result_e;

localparam int P_WIDTH = 28;
localparam int CODE_WIDTH = 20;
localparam bit [31:0] FP32_NAN = 32'h7FC0_0000;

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
  // FP32 on integers

  static function bit f32_is_nan(bit [31:0] f);
    return f[30:23] == 8'hFF && f[22:0] != 0;
  endfunction

  static function bit f32_is_inf(bit [31:0] f);
    return f[30:23] == 8'hFF && f[22:0] == 0;
  endfunction

  static function bit [2:0] flags32(bit [31:0] f);
    if (f32_is_nan(f)) return 3'b100;
    if (f32_is_inf(f)) return f[31] ? 3'b010 : 3'b001;
    return 3'b000;
  endfunction

  // Finite value is (-1)^sign * significand * 2^exponent
  static function void f32_decode(bit [31:0] f, output bit sign,
                                  output longint unsigned significand, output int exponent);
    sign = f[31];
    if (f[30:23] == 0) begin
      significand = longint'(f[22:0]);
      exponent = -149;
    end else begin
      significand = longint'({1'b1, f[22:0]});
      exponent = int'(f[30:23]) - 150;
    end
  endfunction

  // FP16 held exactly in FP32, NaN payload kept
  static function bit [31:0] widen(bit [15:0] h);
    bit sign;
    longint unsigned significand;
    int exponent;
    if (afl_fp16::is_nan(h)) return {h[15], 8'hFF, h[9:0], 13'd0};
    if (afl_fp16::is_inf(h)) return {h[15], 8'hFF, 23'd0};
    if (h[14:0] == 0) return {h[15], 31'd0};
    afl_fp16::decode(h, sign, significand, exponent);
    return round32(sign, 128'(significand), exponent);
  endfunction

  static function int msb128(bit [127:0] value);
    for (int i = 127; i >= 0; i--) if (value[i]) return i;
    return -1;
  endfunction

  // RNE of sign * magnitude * 2^scale to FP32; zero gives +0
  static function bit [31:0] round32(bit sign, bit [127:0] magnitude, int scale);
    int top = msb128(magnitude);
    int quantum;
    int shift;
    bit [127:0] kept;
    bit [127:0] rest;
    bit [127:0] half;
    int field;
    if (top < 0) return 32'h0000_0000;
    quantum = top + scale - 23;
    if (quantum < -149) quantum = -149;
    shift = quantum - scale;
    if (shift <= 0) kept = magnitude << (-shift);
    else if (shift > 126) begin
      // below the smallest subnormal: only a value above half of it rounds up
      kept = (top == shift - 1 && magnitude != (128'd1 << top)) ? 128'd1 : 128'd0;
    end else begin
      kept = magnitude >> shift;
      rest = magnitude & ((128'd1 << shift) - 1);
      half = 128'd1 << (shift - 1);
      if (rest > half || (rest == half && kept[0])) kept++;
    end
    if (kept == 128'd1 << 24) begin
      kept = 128'd1 << 23;
      quantum++;
    end
    if (kept == 0) return {sign, 31'd0};
    if (kept < (128'd1 << 23)) return {sign, 8'd0, kept[22:0]};
    field = quantum + 150;
    if (field >= 255) return {sign, 8'hFF, 23'd0};
    return {sign, field[7:0], kept[22:0]};
  endfunction

  // RNE of sign * magnitude * 2^scale to FP16 for magnitudes of up to 128 bits. Below 2^-26 the
  // result is a signed zero; otherwise we keep 41 bits and a sticky bit, which leaves
  // afl_fp16::round_scaled a shift it can handle for every subnormal.
  static function bit [15:0] round16(bit sign, bit [127:0] magnitude, int scale);
    int top = msb128(magnitude);
    int drop;
    bit sticky;
    bit [127:0] kept;
    if (top < 0) return 16'h0000;
    if (top + scale < -26) return {sign, 15'd0};
    if (top <= 40) return afl_fp16::round_scaled(sign, longint'(magnitude[63:0]), scale);
    drop   = top - 40;
    kept   = magnitude >> drop;
    sticky = (magnitude & ((128'd1 << drop) - 1)) != 0;
    return afl_fp16::round_scaled(sign, longint'(kept[63:0]) | longint'(sticky), scale + drop);
  endfunction

  // FP32 to FP16, round to nearest even; 65520 and above give an infinity, and a NaN keeps its
  // sign and upper ten payload bits unless those are all zero
  static function bit [15:0] narrow(bit [31:0] f);
    bit sign;
    longint unsigned significand;
    int exponent;
    if (f32_is_nan(f)) return {f[31], 5'h1F, f[22:13] == 0 ? 10'h200 : f[22:13]};
    if (f32_is_inf(f)) return {f[31], 15'h7C00};
    if (f[30:0] == 0) return {f[31], 15'd0};
    f32_decode(f, sign, significand, exponent);
    return round16(sign, 128'(significand), exponent);
  endfunction

  // KEEP, SET_ZERO or CLIP on an FP32 value
  static function bit [31:0] special32(bit [31:0] f, bit [1:0] mode);
    if (mode == 2'd1 && (f32_is_nan(f) || f32_is_inf(f))) return 32'h0000_0000;
    if (mode == 2'd2) begin
      if (f32_is_nan(f)) return 32'h0000_0000;
      if (f32_is_inf(f)) return f[31] ? 32'hC77F_E000 : 32'h477F_E000;
    end
    return f;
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

  static function longint saturate(longint value, int width);
    longint top = (64'sd1 <<< (width - 1)) - 1;
    if (value > top) return top;
    if (value < -top - 1) return -top - 1;
    return value;
  endfunction

  // ------------------------------------------------------------------
  // Matrices

  // Code (20-bit) or P (28-bit) matrix
  static function longint fixed_matrix(int matrix[12], int row, longint inputs[3],
                                       int width = CODE_WIDTH);
    longint sum = longint'(matrix[4*row+3]) * 65536;
    for (int j = 0; j < 3; j++) sum += longint'(matrix[4*row+j]) * inputs[j];
    return saturate((sum + 32768) >>> 16, width);
  endfunction

  // Exact sum of FP32 inputs, one rounding to FP32 (half = 0) or FP16 (half = 1) as a pattern
  static function bit [31:0] float_matrix(int matrix[12], int row, bit [31:0] inputs[3], bit half);
    bit positive_inf = 1'b0;
    bit negative_inf = 1'b0;
    bit signed [255:0] sum = 256'(signed'(longint'(matrix[4*row+3]))) <<< 149;
    bit signed [255:0] term;
    bit [255:0] magnitude;
    int scale = -165;
    int top;
    bit [15:0] narrow_result;
    bit [31:0] result;
    bit sign;
    longint unsigned significand;
    int exponent;
    for (int j = 0; j < 3; j++) begin
      int coefficient = matrix[4*row+j];
      if (f32_is_nan(inputs[j])) return half ? 32'(16'h7E00) : FP32_NAN;
      if (f32_is_inf(inputs[j])) begin
        if (coefficient == 0) return half ? 32'(16'h7E00) : FP32_NAN;
        if (inputs[j][31] ^ (coefficient < 0)) negative_inf = 1'b1;
        else positive_inf = 1'b1;
        continue;
      end
      f32_decode(inputs[j], sign, significand, exponent);
      term = 256'(signed'(longint'(coefficient))) * 256'(signed'(significand));
      term = term <<< (exponent + 149);
      sum += sign ? -term : term;
    end
    if (positive_inf && negative_inf) return half ? 32'(16'h7E00) : FP32_NAN;
    if (positive_inf) return half ? 32'(16'h7C00) : 32'h7F80_0000;
    if (negative_inf) return half ? 32'(16'hFC00) : 32'hFF80_0000;

    // units of 2^-165; past 120 bits the low bits fold into a sticky bit
    sign = sum < 0;
    magnitude = sign ? 256'(-sum) : 256'(sum);
    top = 255;
    while (top > 0 && !magnitude[top]) top--;
    if (top > 120) begin
      bit sticky = (magnitude & ((256'd1 << (top - 120)) - 1)) != 0;
      magnitude = (magnitude >> (top - 120)) | 256'(sticky);
      scale += top - 120;
    end
    if (half) return 32'(round16(sign, magnitude[127:0], scale));
    result = round32(sign, magnitude[127:0], scale);
    if (result[30:0] >= 32'h477F_F000) return {sign, 8'hFF, 23'd0};
    return result;
  endfunction

  // ------------------------------------------------------------------
  // Segmented LUT lane

  static function void segment_index(afl_curve curve, int unsigned channel, int unsigned segment,
                                     longint unsigned position, int unsigned bits,
                                     output int unsigned index, output longint unsigned fraction);
    int unsigned base = 0;
    longint unsigned scaled;
    for (int unsigned k = 0; k < segment; k++) base += 1 << curve.lns[channel][k];
    scaled = position << curve.lns[channel][segment];
    index = base + int'(scaled >> bits);
    fraction = scaled & ((64'd1 << bits) - 1);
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

  // Entry pair at index, interpolated; FP32 results are bit patterns
  static function longint entry_value(
      afl_curve curve, int unsigned channel, int unsigned index, longint unsigned fraction,
      int unsigned bits, int unsigned valid, bit interp, afl_curve_result_e kind, bit negate);
    int unsigned intervals = curve.size - 1;
    int unsigned last = (valid == 0 || valid - 1 > intervals) ? intervals : valid - 1;
    bit [15:0] first = curve.value[channel][index>last?last : index];
    bit [15:0] next = curve.value[channel][index+1>last?last : index+1];
    longint r = interp ? longint'(fraction) : 0;
    longint difference = longint'(next) - longint'(first);
    longint result;
    bit [31:0] single;
    bit signed [127:0] blend;
    case (kind)
      CURVE_P: begin
        result = 256 * longint'(first) + ((difference * r * (64'sd1 <<< (20 - bits)) + 2048) >>> 12);
        return negate ? -result : result;
      end
      CURVE_CODE: begin
        result = longint'(first) +
            ((difference * r * (64'sd1 <<< (20 - bits)) + (64'sd1 <<< 19)) >>> 20);
        return negate ? -result : result;
      end
      default: begin
        if (afl_fp16::is_nan(
                first
            ) || afl_fp16::is_inf(
                first
            ) || afl_fp16::is_nan(
                next
            ) || afl_fp16::is_inf(
                next
            ))
          single = widen(first);
        else begin
          blend = (128'(signed'(scaled_half(first))) <<< bits) +
              128'(signed'(scaled_half(next) - scaled_half(first))) * 128'(signed'(r));
          single = blend < 0 ? round32(1'b1, 128'(-blend), -24 - int'(bits)) :
              round32(1'b0, 128'(blend), -24 - int'(bits));
        end
        if (negate) single[31] = ~single[31];
        return longint'(single);
      end
    endcase
  endfunction

  // Lookup with a code address from a value with `width` fraction bits
  static function longint code_lookup(
      afl_curve curve, int unsigned channel, longint value, int unsigned width, int unsigned valid,
      bit interp, bit mirror, afl_curve_result_e kind, bit direct = 1'b0, bit direct_round = 1'b0);
    bit negate = value < 0 && mirror;
    longint magnitude = value >= 0 ? value : (mirror ? -value : 0);
    int unsigned bits = width - 4;
    int unsigned index;
    longint unsigned fraction;
    if (magnitude >= (64'sd1 <<< width)) begin
      index = curve.size - 1;
      fraction = 0;
    end else if (direct) begin
      index = int'((magnitude + (direct_round ? 128 : 0)) >>> 8);
      fraction = 0;
    end else begin
      segment_index(curve, channel, int'(magnitude >>> bits),
                    longint'(magnitude) & ((64'd1 << bits) - 1), bits, index, fraction);
    end
    return entry_value(curve, channel, index, fraction, bits, valid, interp, kind, negate);
  endfunction

  // Light address of FP32 x with normalization factor F: U, or the end of the curve
  static function void light_address(bit [31:0] x, bit [31:0] norm, bit mirror, output bit negate,
                                     output bit at_end, output longint unsigned light);
    bit [31:0] magnitude = x;
    bit sign;
    longint unsigned significand;
    int exponent;
    bit [127:0] product;
    negate = 1'b0;
    at_end = 1'b0;
    light  = 0;
    if (f32_is_nan(x)) magnitude = 32'h0000_0000;
    else if (x[31]) begin
      magnitude = mirror ? {1'b0, x[30:0]} : 32'h0000_0000;
      negate = mirror;
    end
    if (f32_is_inf(magnitude)) begin
      at_end = 1'b1;
      return;
    end
    f32_decode(magnitude, sign, significand, exponent);
    product = 128'(significand) * 128'(norm);
    if (exponent >= 0) begin
      if (exponent > 40) at_end = product != 0;
      else product = product << exponent;
    end else begin
      product = exponent < -120 ? 0 : product >> (-exponent);
    end
    if (product >= 128'h1_0000_0000) at_end = 1'b1;
    light = longint'(product[63:0]);
  endfunction

  // Lookup with a light address from FP32 x and normalization factor F
  static function longint light_lookup(
      afl_curve curve, int unsigned channel, bit [31:0] x, bit [31:0] norm, bit interp, bit mirror,
      afl_curve_result_e kind, bit direct = 1'b0, bit direct_round = 1'b0);
    bit negate;
    bit at_end;
    longint unsigned light;
    int top;
    int unsigned index;
    longint unsigned fraction;
    light_address(x, norm, mirror, negate, at_end, light);
    if (at_end) begin
      index = curve.size - 1;
      fraction = 0;
    end else if (direct) begin
      index = int'((light + (direct_round ? 64'd8388608 : 64'd0)) >> 24);
      fraction = 0;
    end else if (light < 64'h2_0000) begin
      segment_index(curve, channel, 0, light * 8, 20, index, fraction);
    end else begin
      top = afl_fp16::msb(light);
      segment_index(curve, channel, top - 16,
                    top >= 20 ? (light - (64'd1 << top)) >> (top - 20) :
                    (light - (64'd1 << top)) << (20 - top),
                    20, index, fraction);
    end
    return entry_value(curve, channel, index, fraction, 20, CURVE_ENTRIES, interp, kind, negate);
  endfunction

  // ------------------------------------------------------------------
  // Direct transfer selection

  // PQ stage: p = floor(U / 256), 2^24 at the end, negated when mirrored
  static function longint direct_pq(bit [31:0] x, bit [31:0] norm, bit mirror);
    bit negate;
    bit at_end;
    longint unsigned light;
    longint p;
    light_address(x, norm, mirror, negate, at_end, light);
    p = at_end ? 64'sd1 <<< 24 : longint'(light >> 8);
    return negate ? -p : p;
  endfunction

  // Inverse PQ stage: RNE(m S / 2^24) to FP32 with the magnitude m of the code address
  static function bit [31:0] direct_inverse_pq(longint value, bit [15:0] scale, bit mirror);
    bit negate = value < 0 && mirror;
    longint magnitude = value >= 0 ? value : (mirror ? -value : 0);
    bit sign;
    longint unsigned significand;
    int exponent;
    bit [31:0] result;
    if (afl_fp16::is_nan(scale) || afl_fp16::is_inf(scale)) result = widen(scale);
    else begin
      afl_fp16::decode(scale, sign, significand, exponent);
      result = round32(sign, 128'(magnitude) * 128'(significand), exponent - 24);
    end

    // a zero is +0 before the mirror, which can make it -0 as for a curve
    if (result[30:0] == 0) result = 32'h0000_0000;
    if (negate) result[31] = ~result[31];
    return result;
  endfunction

  // ------------------------------------------------------------------
  // Tone map on P values

  static function longint ratio(longint numerator, longint denominator);
    return (numerator * 65536) / denominator;
  endfunction

  static function longint region_factor(longint r, bit [8:0] weight0, bit [8:0] weight1,
                                        bit [7:0] threshold);
    longint above = r - 256 * longint'(threshold);
    if (above < 0) above = 0;
    return (longint'(weight0) * r + longint'(weight1) * above + 128) >>> 8;
  endfunction

  static function longint blend_factor(longint low, longint high, longint x, longint start,
                                       longint stop);
    longint weight = ((x - start) * ((64'sd1 <<< 24) / (stop - start))) >>> 8;
    return low + (((high - low) * weight + 32768) >>> 16);
  endfunction

  static function void tone_map(afl_slot_color color, ref longint value[3]);
    longint t = value[1] < 0 ? 0 : (value[1] > 64'h0FF_FFFF ? 64'h0FF_FFFF : value[1]);
    longint tone = code_lookup(
        color.tone, 1, value[1], 24, color.tone_valid, color.tone_interp, 1'b0, CURVE_P
    );
    longint positive = tone < 0 ? 0 : tone;
    longint lower = t < positive ? t : positive;
    longint upper = t < positive ? positive : t;
    longint r;
    longint x = t >>> 10;
    longint factor[3];
    longint g;
    case (color.cc_mode)
      2'd0: r = upper == 0 ? 65536 : ratio(lower, upper);
      2'd1: r = upper == 0 ? 65536 : ratio(positive, upper);
      2'd2: begin
        if (t == 0) r = positive == 0 ? 65536 : 131071;
        else begin
          r = ratio(positive, t);
          if (r > 131071) r = 131071;
        end
      end
      default: r = 65536;
    endcase
    for (int i = 0; i < 3; i++)
    factor[i] = region_factor(r, color.cc_weight0[i], color.cc_weight1[i], color.cc_threshold[i]);
    if (x <= longint'(color.lt_end)) g = factor[0];
    else if (x < longint'(color.mt_start))
      g = blend_factor(factor[0], factor[1], x, longint'(color.lt_end), longint'(color.mt_start));
    else if (x <= longint'(color.mt_end)) g = factor[1];
    else if (x < longint'(color.ht_start))
      g = blend_factor(factor[1], factor[2], x, longint'(color.mt_end), longint'(color.ht_start));
    else g = factor[2];
    value[1] = tone;
    value[0] = saturate((value[0] * g + 32768) >>> 16, P_WIDTH);
    value[2] = saturate((value[2] * g + 32768) >>> 16, P_WIDTH);
  endfunction

  // A finite FP16 of magnitude below threshold 2^-13 becomes +0
  static function bit [15:0] noise_floor(bit [15:0] h, bit [5:0] threshold);
    if (afl_fp16::is_nan(h) || afl_fp16::is_inf(h)) return h;
    return afl_color_math::abs_below(h, threshold) ? 16'h0000 : h;
  endfunction

  // ------------------------------------------------------------------
  // Input colour of one source pixel

  function void in_color(afl_slot_cfg slot, afl_codes_t codes, output afl_rgba_t pixel);
    afl_slot_color color = slot.color;
    bit is_half = slot.format == FMT_RGBA16F;
    longint fixed[3];
    longint result[3];
    bit [31:0] light[3];
    for (int c = 0; c < 3; c++) fixed[c] = longint'(codes[c]);
    pixel[3] = is_half ? 16'(codes[3]) : from_code(codes[3]);

    // code front and the domain change
    if (is_half) for (int c = 0; c < 3; c++) light[c] = widen(16'(codes[c]));
    else begin
      if (color.fmt_mat_en) begin
        for (int c = 0; c < 3; c++) result[c] = fixed_matrix(color.fmt_mat, c, fixed);
        fixed = result;
      end
      for (int c = 0; c < 3; c++)
      light[c] = color.eotf_en ? 32'(code_lookup(
          color.eotf,
          c,
          fixed[c],
          16,
          color.eotf_valid,
          color.eotf_interp,
          color.eotf_mirror,
          CURVE_FP32,
          color.eotf_lut_mode == 2'd1,
          color.eotf_direct_round
      )) : widen(
          from_code(int'(fixed[c]))
      );
    end

    // RGB to LMS
    if (color.fitp_csc0_en) begin
      bit [31:0] lms[3];
      for (int c = 0; c < 3; c++) begin
        lms[c] = float_matrix(color.fitp_csc0, c, light, 1'b0);
        warn_fitp_csc0 |= flags32(lms[c]);
        lms[c] = special32(lms[c], slot.fp16_mode);
      end
      light = lms;
    end

    // PQ domain
    if (color.fitp_lut_en) begin
      for (int c = 0; c < 3; c++) begin
        if (color.fitp_tfsel == 2'd2)
          fixed[c] = direct_pq(light[c], color.fitp_fp_norm, color.fitp_mirror);
        else
          fixed[c] = light_lookup(
              job.color.fitp,
              c,
              light[c],
              color.fitp_fp_norm,
              color.fitp_interp,
              color.fitp_mirror,
              CURVE_P
          );
      end
      if (color.fitp_csc1_en) begin
        for (int c = 0; c < 3; c++) result[c] = fixed_matrix(color.fitp_csc1, c, fixed, P_WIDTH);
        fixed = result;
      end
      if (color.tone_map_en) tone_map(color, fixed);
      if (color.bitp_csc0_en) begin
        for (int c = 0; c < 3; c++) result[c] = fixed_matrix(color.bitp_csc0, c, fixed, P_WIDTH);
        fixed = result;
      end
      if (color.bitp_lut_en)
        for (int c = 0; c < 3; c++) begin
          if (color.bitp_tfsel == 2'd2)
            light[c] = direct_inverse_pq(fixed[c], color.bitp_fp_scale, color.bitp_mirror);
          else
            light[c] = 32'(code_lookup(
                job.color.bitp,
                c,
                fixed[c],
                24,
                CURVE_ENTRIES,
                color.bitp_interp,
                color.bitp_mirror,
                CURVE_FP32
            ));
        end
    end

    // LMS to RGB, or the plain rounding to FP16
    for (int c = 0; c < 3; c++) begin
      if (color.bitp_csc1_en) begin
        pixel[c] = 16'(float_matrix(color.bitp_csc1, c, light, 1'b1));
        pixel[c] = noise_floor(pixel[c], color.bitp_noise_threshold);
        warn_bitp_csc1 |= flags(pixel[c]);
        pixel[c] = afl_fp16::special(pixel[c], slot.fp16_mode);
      end else pixel[c] = narrow(light[c]);
    end
  endfunction

  // ------------------------------------------------------------------
  // Output colour and formatter

  // Clamp with -0 equal to +0 and NaN passed
  static function bit [15:0] clamp_half(bit [15:0] value, bit [15:0] low, bit [15:0] high);
    if (afl_fp16::is_nan(value)) return value;
    if (afl_color_math::from_half(value) > afl_color_math::from_half(high)) value = high;
    if (afl_color_math::from_half(value) < afl_color_math::from_half(low)) value = low;
    return value;
  endfunction

  // n-bit code of a 16-bit output code
  static function int unsigned fixed_code(longint value, int unsigned bits, bit [1:0] mode);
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
    bit [31:0] light[3];
    longint fixed[3];
    longint result[3];
    bit is_fixed = 1'b0;
    bit [31:0] word;
    for (int c = 0; c < 3; c++) half[c] = pixel[c];

    // OCSC0, OETF and OCSC1 up to the selected stage
    if (color.ocsc0_en) begin
      for (int c = 0; c < 3; c++) light[c] = widen(pixel[c]);
      for (int c = 0; c < 3; c++) begin
        half[c] = 16'(float_matrix(color.ocsc0, c, light, 1'b1));
        warn_ocsc0 |= flags(half[c]);
        half[c] = afl_fp16::special(half[c], job.out_fp16_mode);
      end
    end
    if (color.source != OUTHUB_OCSC0 && color.oetf_en) begin
      for (int c = 0; c < 3; c++) begin
        bit [15:0] x = half[c];
        if (!afl_fp16::is_nan(
                x
            ) && !afl_fp16::is_inf(
                x
            ) && afl_color_math::abs_below(
                x, color.oetf_noise_threshold
            ))
          x = 16'h0000;
        fixed[c] = light_lookup(
            color.oetf,
            c,
            widen(
                x
            ),
            color.oetf_fp_norm,
            color.oetf_interp,
            color.oetf_mirror,
            CURVE_CODE,
            color.oetf_lut_mode == 2'd1,
            color.oetf_direct_round
        );
        fixed[c] = fixed[c] < 0 ? 0 : (fixed[c] > 65535 ? 65535 : fixed[c]);
      end
      is_fixed = 1'b1;
      if (color.source == OUTHUB_OCSC1 && color.ocsc1_en) begin
        for (int c = 0; c < 3; c++) result[c] = fixed_matrix(color.ocsc1, c, fixed);
        fixed = result;
      end
    end

    // FP16 bits taken as U0.16 codes
    if (!is_fixed && color.input_u16 && job.out_format != FMT_RGBA16F) begin
      for (int c = 0; c < 3; c++) fixed[c] = longint'(half[c]);
      is_fixed = 1'b1;
    end

    // clamps
    if (color.clamp_en)
      for (int c = 0; c < 3; c++) begin
        if (is_fixed) begin
          if (fixed[c] > longint'(color.clamp_max[c])) fixed[c] = longint'(color.clamp_max[c]);
          if (fixed[c] < longint'(color.clamp_min[c])) fixed[c] = longint'(color.clamp_min[c]);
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
      bytes[argb8_lane(job.out_format, c)] = 8'(model.fixed_code(fixed[c], 8, job.round_mode, c));
      bytes[argb8_lane(job.out_format, 3)] = 8'(model.half_code(pixel[3], 8, job.round_mode, 3));
      alpha_lanes[argb8_lane(job.out_format, 3)] = 1'b1;
    end else if (job.out_format == FMT_A2R10G10B10) begin
      word = {
        2'(model.half_code(pixel[3], 2, job.round_mode, 3)),
        10'(model.fixed_code(fixed[0], 10, job.round_mode, 0)),
        10'(model.fixed_code(fixed[1], 10, job.round_mode, 1)),
        10'(model.fixed_code(fixed[2], 10, job.round_mode, 2))
      };
      for (int i = 0; i < 4; i++) bytes[i] = word[8*i+:8];
      alpha_lanes[3] = 1'b1;
    end else if (afl_yuv_format::is_yuv(job.out_format)) begin
      for (int c = 0; c < 3; c++)
      model.yuv_codes[c] =
          model.fixed_code(fixed[c], afl_yuv_format::depth(job.out_format), job.round_mode, c);
    end else begin
      model.unsupported++;
    end
  endfunction

endclass
