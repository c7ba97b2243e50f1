// FP16 and fixed-point arithmetic on integers
class afl_fp16;

  static bit [15:0] unorm_cache[int unsigned];

  static function bit is_nan(bit [15:0] h);
    return h[14:10] == 5'h1F && h[9:0] != 0;
  endfunction

  static function bit is_inf(bit [15:0] h);
    return h[14:10] == 5'h1F && h[9:0] == 0;
  endfunction

  // Finite value is (-1)^sign * significand * 2^exponent
  static function void decode(bit [15:0] h, output bit sign, output longint unsigned significand,
                              output int exponent);
    sign = h[15];
    if (h[14:10] == 0) begin
      significand = longint'(h[9:0]);
      exponent = -24;
    end else begin
      significand = longint'({1'b1, h[9:0]});
      exponent = int'(h[14:10]) - 25;
    end
  endfunction

  static function int msb(longint unsigned value);
    for (int i = 63; i >= 0; i--) if (value[i]) return i;
    return -1;
  endfunction

  // Packs kept * 2^quantum, kept below 2^11 after rounding
  static function bit [15:0] pack(bit sign, longint unsigned kept, int quantum);
    int biased;
    if (kept == 2048) begin
      kept = 1024;
      quantum++;
    end
    if (kept == 0) return {sign, 15'd0};
    if (kept < 1024) return {sign, 5'd0, kept[9:0]};
    biased = quantum + 25;
    if (biased >= 31) return {sign, 15'h7C00};
    return {sign, biased[4:0], kept[9:0]};
  endfunction

  // RNE of sign * magnitude * 2^scale; an exact zero gives +0
  static function bit [15:0] round_scaled(bit sign, longint unsigned magnitude, int scale);
    int top;
    int quantum;
    int shift;
    longint unsigned kept;
    longint unsigned rest;
    longint unsigned half;
    if (magnitude == 0) return 16'h0000;
    top = msb(magnitude);
    quantum = top + scale - 10;
    if (quantum < -24) quantum = -24;
    shift = quantum - scale;
    if (shift > 60) return {sign, 15'd0};
    if (shift <= 0) begin
      // exact, but may be past the FP16 range
      if (top - shift > 40) return {sign, 15'h7C00};
      kept = magnitude << (-shift);
      if (kept >= 2048) return {sign, 15'h7C00};
      return pack(sign, kept, quantum);
    end
    kept = magnitude >> shift;
    rest = magnitude & ((64'd1 << shift) - 1);
    half = 64'd1 << (shift - 1);
    if (rest > half || (rest == half && kept[0])) kept++;
    return pack(sign, kept, quantum);
  endfunction

  // RNE of numerator / denominator, both positive
  static function bit [15:0] round_ratio(longint unsigned numerator, longint unsigned denominator);
    int exponent;
    int quantum;
    longint unsigned scaled;
    longint unsigned divisor;
    longint unsigned kept;
    longint unsigned rest;
    if (numerator == 0) return 16'h0000;
    exponent = msb(numerator) - msb(denominator);
    if (exponent >= 0) begin
      if (numerator < (denominator << exponent)) exponent--;
    end else if ((numerator << (-exponent)) < denominator) begin
      exponent--;
    end
    quantum = exponent - 10;
    if (quantum < -24) quantum = -24;
    if (quantum <= 0) begin
      scaled  = numerator << (-quantum);
      divisor = denominator;
    end else begin
      scaled  = numerator;
      divisor = denominator << quantum;
    end
    kept = scaled / divisor;
    rest = scaled % divisor;
    if (2 * rest > divisor || (2 * rest == divisor && kept[0])) kept++;
    if (quantum + 25 >= 31 && kept >= 1024) return 16'h7C00;
    return pack(1'b0, kept, quantum);
  endfunction

  // Fixed-point component code c meaning c/65535
  static function bit [15:0] from_unorm16(bit [15:0] code);
    if (!unorm_cache.exists(code)) unorm_cache[code] = round_ratio(longint'(code), 65535);
    return unorm_cache[code];
  endfunction

  // U0.16 constant k widened to k + (k >> 15), meaning k'/65536
  static function bit [16:0] widen(bit [15:0] k);
    return 17'(k) + 17'(k >> 15);
  endfunction

  static function bit [15:0] from_u016(bit [15:0] k);
    return round_scaled(1'b0, longint'(widen(k)), -16);
  endfunction

  // A16: round half up of clamp(a, 0, 1) * 65536, NaN giving 0
  static function bit [16:0] alpha16(bit [15:0] a);
    bit sign;
    longint unsigned significand;
    int exponent;
    int shift;
    if (is_nan(a) || a[15]) return 17'd0;
    if (is_inf(a) || a >= 16'h3C00) return 17'd65536;
    decode(a, sign, significand, exponent);
    shift = exponent + 16;
    if (shift >= 0) return 17'(significand << shift);
    return 17'((significand + (64'd1 << (-shift - 1))) >> (-shift));
  endfunction

  // Product of two U1.16 factors
  static function bit [16:0] factor_mul(bit [16:0] x, bit [16:0] y);
    return 17'((longint'(x) * longint'(y) + 32768) >> 16);
  endfunction

  // RNE_FP16(fs * src + fd * dst) with the blender's special-value rules
  static function bit [15:0] blend(bit [16:0] fs, bit [15:0] src, bit [16:0] fd, bit [15:0] dst);
    bit src_inf;
    bit dst_inf;
    bit sign;
    longint unsigned significand;
    int exponent;
    longint signed_sum;
    longint term;
    if (is_nan(src) || is_nan(dst)) return 16'h7E00;
    src_inf = is_inf(src);
    dst_inf = is_inf(dst);
    if ((src_inf && fs == 0) || (dst_inf && fd == 0)) return 16'h7E00;
    if (src_inf && dst_inf) return src[15] == dst[15] ? src : 16'h7E00;
    if (src_inf) return src;
    if (dst_inf) return dst;

    // both terms in units of 2^-40
    decode(src, sign, significand, exponent);
    term = longint'((longint'(fs) * significand) << (exponent + 24));
    signed_sum = sign ? -term : term;
    decode(dst, sign, significand, exponent);
    term = longint'((longint'(fd) * significand) << (exponent + 24));
    signed_sum += sign ? -term : term;
    if (signed_sum < 0) return round_scaled(1'b1, longint'(-signed_sum), -40);
    return round_scaled(1'b0, longint'(signed_sum), -40);
  endfunction

  // KEEP, SET_ZERO or CLIP handling of Inf and NaN
  static function bit [15:0] special(bit [15:0] h, bit [1:0] mode);
    if (mode == 2'd1 && (is_nan(h) || is_inf(h))) return 16'h0000;
    if (mode == 2'd2) begin
      if (is_nan(h)) return 16'h0000;
      if (is_inf(h)) return h[15] ? 16'hFBFF : 16'h7BFF;
    end
    return h;
  endfunction

  // n-bit output code of an FP16 value, rounding modes 0 to 2
  static function int unsigned to_code(bit [15:0] h, int unsigned bits, bit [1:0] mode);
    int unsigned top = (1 << bits) - 1;
    bit sign;
    longint unsigned significand;
    int exponent;
    longint unsigned product;
    longint unsigned whole;
    longint unsigned rest;
    longint unsigned half;
    int shift;
    if (is_nan(h) || h[15]) return 0;
    if (is_inf(h) || h >= 16'h3C00) return top;
    decode(h, sign, significand, exponent);
    product = significand * longint'(top);
    shift = -exponent;
    whole = product >> shift;
    rest = product & ((64'd1 << shift) - 1);
    half = 64'd1 << (shift - 1);
    case (mode)
      2'd1: if (rest >= half) whole++;
      2'd2: if (rest > half || (rest == half && whole[0])) whole++;
      default: ;
    endcase
    return int'(whole);
  endfunction

endclass
