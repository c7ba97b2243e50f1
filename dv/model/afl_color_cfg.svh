// Colour stage configuration of slots and output, and the curve tables in memory

typedef class afl_heap;

localparam int unsigned CURVE_ENTRIES = 513;
localparam int unsigned TONE_ENTRIES = 1025;
localparam int unsigned CURVE_HEADER_BYTES = 32;
localparam longint S5_16_ONE = 64'h1_0000;

// Output hub sources
localparam bit [2:0] OUTHUB_OCSC0 = 3'd0;
localparam bit [2:0] OUTHUB_OETF = 3'd2;
localparam bit [2:0] OUTHUB_OCSC1 = 3'd3;

// Descriptor bit fields, shared by the colour sections
class afl_desc_bits;

  static function void put(ref bit [7:0] image[], input int unsigned offset, input int unsigned lsb,
                           input int unsigned width, input longint unsigned value);
    for (int unsigned b = 0; b < width; b++) begin
      int unsigned position = offset * 8 + lsb + b;
      image[position/8][position%8] = value[b];
    end
  endfunction

  static function longint unsigned get(ref bit [7:0] image[], input int unsigned offset,
                                       input int unsigned lsb, input int unsigned width);
    longint unsigned value = 0;
    for (int unsigned b = 0; b < width; b++) begin
      int unsigned position = offset * 8 + lsb + b;
      value[b] = image[position/8][position%8];
    end
    return value;
  endfunction

  static function void put_matrix(ref bit [7:0] image[], input int unsigned offset,
                                  input int matrix[12]);
    for (int unsigned i = 0; i < 12; i++) put(image, offset + 4 * i, 0, 32, 32'(matrix[i]));
  endfunction

  static function void get_matrix(ref bit [7:0] image[], input int unsigned offset,
                                  output int matrix[12]);
    for (int unsigned i = 0; i < 12; i++) matrix[i] = int'(32'(get(image, offset + 4 * i, 0, 32)));
  endfunction

  static function void put_address(ref bit [7:0] image[], input int unsigned offset,
                                   input afl_addr_t address);
    put(image, offset, 0, 40, address);
  endfunction

  static function afl_addr_t get_address(ref bit [7:0] image[], input int unsigned offset);
    return afl_addr_t'(get(image, offset, 0, 40));
  endfunction

endclass

// Real-valued helpers for building curves and matrices
class afl_color_math;

  // Correctly rounded FP16 of a double, overflow to infinity
  static function bit [15:0] to_half(real value);
    bit sign = value < 0.0;
    real magnitude = sign ? -value : value;
    int exponent;
    longint unsigned significand;
    if (magnitude == 0.0) return 16'h0000;
    exponent = $floor($ln(magnitude) / $ln(2.0));
    if ($pow(2.0, exponent) > magnitude) exponent--;
    if ($pow(2.0, exponent + 1) <= magnitude) exponent++;
    significand = longint'(magnitude * $pow(2.0, 52 - exponent));
    return afl_fp16::round_scaled(sign, significand, exponent - 52);
  endfunction

  static function real from_half(bit [15:0] h);
    bit sign;
    longint unsigned significand;
    int exponent;
    real value;
    if (afl_fp16::is_inf(h)) return h[15] ? -1.0e30 : 1.0e30;
    afl_fp16::decode(h, sign, significand, exponent);
    value = real'(significand) * $pow(2.0, exponent);
    return sign ? -value : value;
  endfunction

  // Finite FP16 of magnitude below threshold * 2^-13
  static function bit abs_below(bit [15:0] h, bit [5:0] threshold);
    bit sign;
    longint unsigned significand;
    int exponent;
    afl_fp16::decode(h, sign, significand, exponent);
    return (significand << (exponent + 24)) < (longint'(threshold) << 11);
  endfunction

  static function int to_s5_16(real value);
    real scaled = value * 65536.0;
    if (scaled > 2147483647.0) return 32'h7FFF_FFFF;
    if (scaled < -2147483648.0) return 32'h8000_0000;
    return int'(scaled);
  endfunction

  static function bit [15:0] to_unorm16(real value);
    if (value <= 0.0) return 16'h0000;
    if (value >= 1.0) return 16'hFFFF;
    return 16'(longint'(value * 65535.0));
  endfunction

  // SMPTE ST 2084: signal in [0, 1] to luminance over 10,000 nits, and back
  static function real pq_eotf(real signal);
    real m1 = 2610.0 / 16384.0;
    real m2 = 2523.0 / 4096.0 * 128.0;
    real c1 = 3424.0 / 4096.0;
    real c2 = 2413.0 / 4096.0 * 32.0;
    real c3 = 2392.0 / 4096.0 * 32.0;
    real power;
    real numerator;
    if (signal <= 0.0) return 0.0;
    power = $pow(signal, 1.0 / m2);
    numerator = power - c1;
    if (numerator < 0.0) numerator = 0.0;
    return $pow(numerator / (c2 - c3 * power), 1.0 / m1);
  endfunction

  static function real pq_inverse(real luminance);
    real m1 = 2610.0 / 16384.0;
    real m2 = 2523.0 / 4096.0 * 128.0;
    real c1 = 3424.0 / 4096.0;
    real c2 = 2413.0 / 4096.0 * 32.0;
    real c3 = 2392.0 / 4096.0 * 32.0;
    real power;
    if (luminance <= 0.0) return 0.0;
    power = $pow(luminance, m1);
    return $pow((c1 + c2 * power) / (1.0 + c3 * power), m2);
  endfunction

endclass

// A function of t in [0, 1] that a curve samples, already in the entry's encoding
virtual class afl_curve_shape;
  pure virtual function bit [15:0] entry(real t, int unsigned channel);
endclass

// Monotone random curve in U0.16 or FP16, different per channel
class afl_random_shape extends afl_curve_shape;
  real gamma[3];
  real scale[3];
  bit  half;

  function new(bit half, real max_value = 1.0);
    this.half = half;
    foreach (gamma[c]) begin
      gamma[c] = 0.3 + 3.0 * real'($urandom_range(1000, 0)) / 1000.0;
      scale[c] = max_value * (0.25 + 0.75 * real'($urandom_range(1000, 0)) / 1000.0);
    end
  endfunction

  virtual function bit [15:0] entry(real t, int unsigned channel);
    real value = scale[channel] * $pow(t, gamma[channel]);
    return half ? afl_color_math::to_half(value) : afl_color_math::to_unorm16(value);
  endfunction
endclass

// VSSLUT curve: header of lns fields per channel, then R, G, B entries
class afl_curve;

  string name;
  int unsigned size;
  bit [2:0] lns[3][16];
  bit [15:0] value[3][];
  afl_addr_t addr;

  function new(string name, int unsigned size = CURVE_ENTRIES);
    this.name = name;
    this.size = size;
    foreach (value[c]) begin
      value[c] = new[size];
      foreach (value[c][i]) value[c][i] = 16'h0000;
    end
    uniform_layout();
  endfunction

  function int unsigned bytes();
    return CURVE_HEADER_BYTES + 8 * size;
  endfunction

  function int unsigned intervals(int unsigned channel);
    int unsigned total = 0;
    foreach (lns[channel][k]) total += 1 << lns[channel][k];
    return total;
  endfunction

  // Entries a layout uses, which is what the valid-entry fields normally hold
  function int unsigned used_entries(int unsigned channel = 0);
    return intervals(channel) + 1;
  endfunction

  // Input t of entry `index` in the channel's layout; entries past the layout sit at 1.0
  function real position(int unsigned channel, int unsigned index);
    int unsigned base = 0;
    for (int unsigned k = 0; k < 16; k++) begin
      int unsigned count = 1 << lns[channel][k];
      if (index < base + count) return (real'(k) + real'(index - base) / real'(count)) / 16.0;
      base += count;
    end
    return 1.0;
  endfunction

  // Normalized light of entry `index` when the curve is read by a light address (octave segments)
  function real light_position(int unsigned channel, int unsigned index);
    int unsigned base = 0;
    for (int unsigned k = 0; k < 16; k++) begin
      int unsigned count = 1 << lns[channel][k];
      real part;
      if (index < base + count) begin
        part = real'(index - base) / real'(count);
        if (k == 0) return part * $pow(2.0, -15);
        return $pow(2.0, real'(k) - 16.0) * (1.0 + part);
      end
      base += count;
    end
    return 1.0;
  endfunction

  // Same spacing in every segment, filling the whole table
  function void uniform_layout();
    int unsigned per_segment = (size - 1) / 16;
    int unsigned bits = 0;
    while ((2 << bits) <= per_segment && bits < 7) bits++;
    foreach (lns[c, k]) lns[c][k] = 3'(bits);
  endfunction

  // Intervals handed out one segment at a time, more where `weight` is large
  function void weighted_layout(int unsigned channel, real weight[16]);
    bit [2:0] bits[16];
    int unsigned total = 16;
    forever begin
      int  best = -1;
      real best_score = 0.0;
      for (int unsigned k = 0; k < 16; k++) begin
        real score = weight[k] / real'(1 << bits[k]);
        if (bits[k] == 3'd7 || total + (1 << bits[k]) > size - 1) continue;
        if (best < 0 || score > best_score) begin
          best = k;
          best_score = score;
        end
      end
      if (best < 0) break;
      total += 1 << bits[best];
      bits[best]++;
    end
    foreach (bits[k]) lns[channel][k] = bits[k];
  endfunction

  // Random valid layout; `fill` keeps adding until no segment can double
  function void random_layout(int unsigned channel, bit fill = 1'b1);
    bit [2:0] bits[16];
    int unsigned total = 16;
    int unsigned budget = fill ? size - 1 : $urandom_range(size - 1, 16);
    for (int unsigned tries = 0; tries < 400; tries++) begin
      int unsigned k = $urandom_range(15, 0);
      if (bits[k] == 3'd7 || total + (1 << bits[k]) > budget) continue;
      total += 1 << bits[k];
      bits[k]++;
    end
    foreach (bits[k]) lns[channel][k] = bits[k];
  endfunction

  function void copy_layout(int unsigned from, int unsigned to);
    lns[to] = lns[from];
  endfunction

  // Entries sampled from a shape at their code or light positions
  function void fill(afl_curve_shape shape, bit light = 1'b0);
    foreach (value[c])
    foreach (value[c][i])
    value[c][i] = shape.entry(light ? light_position(c, i) : position(c, i), c);
  endfunction

  function void fill_random();
    foreach (value[c]) foreach (value[c][i]) value[c][i] = 16'($urandom());
  endfunction

  // Header words 0 to 2 hold the channel layouts, word 3 is zero
  function void pack(output bit [7:0] image[]);
    image = new[bytes()];
    foreach (image[i]) image[i] = 8'h00;
    for (int unsigned c = 0; c < 3; c++)
    for (int unsigned k = 0; k < 16; k++) afl_desc_bits::put(image, 8 * c, 3 * k, 3, lns[c][k]);
    for (int unsigned i = 0; i < size; i++)
    for (int unsigned c = 0; c < 3; c++)
    afl_desc_bits::put(image, CURVE_HEADER_BYTES + 8 * i + 2 * c, 0, 16, value[c][i]);
  endfunction

  function void load(afl_image image);
    bit [7:0] bytes_out[];
    pack(bytes_out);
    foreach (bytes_out[i]) image.poke(afl_addr_t'(addr + i), bytes_out[i]);
  endfunction

  function void place(afl_heap heap);
    addr = heap.alloc(bytes(), 256);
  endfunction

  function void add_guard(afl_axi_mem mem, string owner);
    mem.add_guard({owner, " ", name, " curve"}, addr, (bytes() + 31) / 32 * 32, AFL_ACCESS_READ);
  endfunction

  function afl_curve clone();
    afl_curve copy = new(name, size);
    copy.lns = lns;
    foreach (value[c]) copy.value[c] = value[c];
    return copy;
  endfunction

endclass

// Per-slot colour fields
class afl_slot_color;

  bit fmt_mat_en;
  bit eotf_en;
  bit fitp_csc0_en;
  bit fitp_lut_en;
  bit fitp_csc1_en;
  bit bitp_csc0_en;
  bit bitp_lut_en;
  bit bitp_csc1_en;
  bit tone_map_en;

  bit [1:0] eotf_lut_mode;
  bit eotf_interp = 1'b1;
  bit eotf_mirror;
  bit [9:0] eotf_valid = 10'(CURVE_ENTRIES);
  bit eotf_direct_round;
  bit fitp_interp = 1'b1;
  bit fitp_mirror;
  bit [1:0] fitp_tfsel;
  bit bitp_interp = 1'b1;
  bit bitp_mirror;
  bit [1:0] bitp_tfsel;
  bit [5:0] bitp_noise_threshold;
  bit [15:0] bitp_fp_scale = 16'h3C00;
  bit tone_interp = 1'b1;
  bit [1:0] cc_mode;
  bit [10:0] tone_valid = 11'(TONE_ENTRIES);
  bit [15:0] lt_end;
  bit [15:0] mt_start;
  bit [15:0] mt_end;
  bit [15:0] ht_start;

  // Low, mid and high tone regions
  bit [8:0] cc_weight0[3];
  bit [8:0] cc_weight1[3];
  bit [7:0] cc_threshold[3];

  int fmt_mat[12];
  int fitp_csc0[12];
  int fitp_csc1[12];
  int bitp_csc0[12];
  int bitp_csc1[12];
  bit [31:0] fitp_fp_norm;

  afl_curve eotf;
  afl_curve tone;

  function new();
    eotf = new("eotf", CURVE_ENTRIES);
    tone = new("tone", TONE_ENTRIES);
    set_identity(fmt_mat);
    set_identity(fitp_csc0);
    set_identity(fitp_csc1);
    set_identity(bitp_csc0);
    set_identity(bitp_csc1);
  endfunction

  static function void set_identity(output int matrix[12]);
    foreach (matrix[i]) matrix[i] = (i % 5 == 0) ? int'(S5_16_ONE) : 0;
  endfunction

  static function void set_matrix(output int matrix[12], input real coefficients[12]);
    foreach (matrix[i]) matrix[i] = afl_color_math::to_s5_16(coefficients[i]);
  endfunction

  function bit any_stage();
    return fmt_mat_en | eotf_en | fitp_csc0_en | fitp_lut_en | fitp_csc1_en | bitp_csc0_en |
        bitp_lut_en | bitp_csc1_en | tone_map_en;
  endfunction

  // Direct mode reads the same table, so it is fetched in either mode
  function bit loads_eotf();
    return eotf_en;
  endfunction

  function void place(afl_heap heap);
    eotf.place(heap);
    tone.place(heap);
  endfunction

  function void load(afl_image image);
    if (loads_eotf()) eotf.load(image);
    if (tone_map_en) tone.load(image);
  endfunction

  function void add_guards(afl_axi_mem mem, string owner);
    if (loads_eotf()) eotf.add_guard(mem, owner);
    if (tone_map_en) tone.add_guard(mem, owner);
  endfunction

  function void pack(ref bit [7:0] image[], input int unsigned base);
    afl_desc_bits::put(image, base + D_SLOT_FMTMATEN, D_SLOT_FMTMATEN_LSB, 1, fmt_mat_en);
    afl_desc_bits::put(image, base + D_SLOT_EOTFEN, D_SLOT_EOTFEN_LSB, 1, eotf_en);
    afl_desc_bits::put(image, base + D_SLOT_FITPCSC0MATEN, D_SLOT_FITPCSC0MATEN_LSB, 1,
                       fitp_csc0_en);
    afl_desc_bits::put(image, base + D_SLOT_FITPLUTEN, D_SLOT_FITPLUTEN_LSB, 1, fitp_lut_en);
    afl_desc_bits::put(image, base + D_SLOT_FITPCSC1MATEN, D_SLOT_FITPCSC1MATEN_LSB, 1,
                       fitp_csc1_en);
    afl_desc_bits::put(image, base + D_SLOT_BITPCSC0MATEN, D_SLOT_BITPCSC0MATEN_LSB, 1,
                       bitp_csc0_en);
    afl_desc_bits::put(image, base + D_SLOT_BITPLUTEN, D_SLOT_BITPLUTEN_LSB, 1, bitp_lut_en);
    afl_desc_bits::put(image, base + D_SLOT_BITPCSC1MATEN, D_SLOT_BITPCSC1MATEN_LSB, 1,
                       bitp_csc1_en);
    afl_desc_bits::put(image, base + D_SLOT_TONEMAPEN, D_SLOT_TONEMAPEN_LSB, 1, tone_map_en);

    // EOTF
    afl_desc_bits::put(image, base + D_SLOT_EOTFVSSLUTMODE, D_SLOT_EOTFVSSLUTMODE_LSB, 2,
                       eotf_lut_mode);
    afl_desc_bits::put(image, base + D_SLOT_EOTFVSSLUTINTERP, D_SLOT_EOTFVSSLUTINTERP_LSB, 1,
                       eotf_interp);
    afl_desc_bits::put(image, base + D_SLOT_EOTFVSSLUTMIRROR, D_SLOT_EOTFVSSLUTMIRROR_LSB, 1,
                       eotf_mirror);
    afl_desc_bits::put(image, base + D_SLOT_EOTFVALIDENTRYNUM, D_SLOT_EOTFVALIDENTRYNUM_LSB, 10,
                       eotf_valid);
    afl_desc_bits::put(image, base + D_SLOT_EOTFDIRECTROUND, D_SLOT_EOTFDIRECTROUND_LSB, 1,
                       eotf_direct_round);

    // ICtCp luts
    afl_desc_bits::put(image, base + D_SLOT_FITPLUTINTERP, D_SLOT_FITPLUTINTERP_LSB, 1,
                       fitp_interp);
    afl_desc_bits::put(image, base + D_SLOT_FITPLUTMIRROR, D_SLOT_FITPLUTMIRROR_LSB, 1,
                       fitp_mirror);
    afl_desc_bits::put(image, base + D_SLOT_FITPLUTTFSEL, D_SLOT_FITPLUTTFSEL_LSB, 2, fitp_tfsel);
    afl_desc_bits::put(image, base + D_SLOT_BITPLUTINTERP, D_SLOT_BITPLUTINTERP_LSB, 1,
                       bitp_interp);
    afl_desc_bits::put(image, base + D_SLOT_BITPLUTMIRROR, D_SLOT_BITPLUTMIRROR_LSB, 1,
                       bitp_mirror);
    afl_desc_bits::put(image, base + D_SLOT_BITPLUTTFSEL, D_SLOT_BITPLUTTFSEL_LSB, 2, bitp_tfsel);
    afl_desc_bits::put(image, base + D_SLOT_BITPCSC1NOISETHRESHOLD,
                       D_SLOT_BITPCSC1NOISETHRESHOLD_LSB, 6, bitp_noise_threshold);
    afl_desc_bits::put(image, base + D_SLOT_BITPLUTFPSCALE, D_SLOT_BITPLUTFPSCALE_LSB, 16,
                       bitp_fp_scale);
    afl_desc_bits::put(image, base + D_SLOT_FITPLUTFPNORM, D_SLOT_FITPLUTFPNORM_LSB, 32,
                       fitp_fp_norm);

    // tone map
    afl_desc_bits::put(image, base + D_SLOT_TONEMAPVSSLUTINTERP, D_SLOT_TONEMAPVSSLUTINTERP_LSB, 1,
                       tone_interp);
    afl_desc_bits::put(image, base + D_SLOT_TONEMAPCCFACTORMODE, D_SLOT_TONEMAPCCFACTORMODE_LSB, 2,
                       cc_mode);
    afl_desc_bits::put(image, base + D_SLOT_TONEMAPVALIDENTRYNUM, D_SLOT_TONEMAPVALIDENTRYNUM_LSB,
                       11, tone_valid);
    afl_desc_bits::put(image, base + D_SLOT_TMO_LT_END, D_SLOT_TMO_LT_END_LSB, 16, lt_end);
    afl_desc_bits::put(image, base + D_SLOT_TMO_MT_START, D_SLOT_TMO_MT_START_LSB, 16, mt_start);
    afl_desc_bits::put(image, base + D_SLOT_TMO_MT_END, D_SLOT_TMO_MT_END_LSB, 16, mt_end);
    afl_desc_bits::put(image, base + D_SLOT_TMO_HT_START, D_SLOT_TMO_HT_START_LSB, 16, ht_start);
    for (int unsigned r = 0; r < 3; r++) begin
      int unsigned offset = base + D_SLOT_TMO_LT_CC_WEIGHT0 + 4 * r;
      afl_desc_bits::put(image, offset, D_SLOT_TMO_LT_CC_WEIGHT0_LSB, 9, cc_weight0[r]);
      afl_desc_bits::put(image, offset, D_SLOT_TMO_LT_CC_WEIGHT1_LSB, 9, cc_weight1[r]);
      afl_desc_bits::put(image, offset, D_SLOT_TMO_LT_CC_THRESHOLD_LSB, 8, cc_threshold[r]);
    end

    // matrices and curves
    afl_desc_bits::put_matrix(image, base + D_SLOT_FMTMATCOEFF, fmt_mat);
    afl_desc_bits::put_matrix(image, base + D_SLOT_FITPCSC0MATCOEFF, fitp_csc0);
    afl_desc_bits::put_matrix(image, base + D_SLOT_FITPCSC1MATCOEFF, fitp_csc1);
    afl_desc_bits::put_matrix(image, base + D_SLOT_BITPCSC0MATCOEFF, bitp_csc0);
    afl_desc_bits::put_matrix(image, base + D_SLOT_BITPCSC1MATCOEFF, bitp_csc1);
    afl_desc_bits::put_address(image, base + D_SLOT_EOTFCURVEADDR, eotf.addr);
    afl_desc_bits::put_address(image, base + D_SLOT_TONECURVEADDR, tone.addr);
  endfunction

  function void unpack(ref bit [7:0] image[], input int unsigned base);
    fmt_mat_en = 1'(afl_desc_bits::get(image, base + D_SLOT_FMTMATEN, D_SLOT_FMTMATEN_LSB, 1));
    eotf_en = 1'(afl_desc_bits::get(image, base + D_SLOT_EOTFEN, D_SLOT_EOTFEN_LSB, 1));
    fitp_csc0_en =
        1'(afl_desc_bits::get(image, base + D_SLOT_FITPCSC0MATEN, D_SLOT_FITPCSC0MATEN_LSB, 1));
    fitp_lut_en = 1'(afl_desc_bits::get(image, base + D_SLOT_FITPLUTEN, D_SLOT_FITPLUTEN_LSB, 1));
    fitp_csc1_en =
        1'(afl_desc_bits::get(image, base + D_SLOT_FITPCSC1MATEN, D_SLOT_FITPCSC1MATEN_LSB, 1));
    bitp_csc0_en =
        1'(afl_desc_bits::get(image, base + D_SLOT_BITPCSC0MATEN, D_SLOT_BITPCSC0MATEN_LSB, 1));
    bitp_lut_en = 1'(afl_desc_bits::get(image, base + D_SLOT_BITPLUTEN, D_SLOT_BITPLUTEN_LSB, 1));
    bitp_csc1_en =
        1'(afl_desc_bits::get(image, base + D_SLOT_BITPCSC1MATEN, D_SLOT_BITPCSC1MATEN_LSB, 1));
    tone_map_en = 1'(afl_desc_bits::get(image, base + D_SLOT_TONEMAPEN, D_SLOT_TONEMAPEN_LSB, 1));

    eotf_lut_mode =
        2'(afl_desc_bits::get(image, base + D_SLOT_EOTFVSSLUTMODE, D_SLOT_EOTFVSSLUTMODE_LSB, 2));
    eotf_interp = 1'(
        afl_desc_bits::get(image, base + D_SLOT_EOTFVSSLUTINTERP, D_SLOT_EOTFVSSLUTINTERP_LSB, 1));
    eotf_mirror = 1'(
        afl_desc_bits::get(image, base + D_SLOT_EOTFVSSLUTMIRROR, D_SLOT_EOTFVSSLUTMIRROR_LSB, 1));
    eotf_valid = 10'(afl_desc_bits::get(image, base + D_SLOT_EOTFVALIDENTRYNUM,
                                        D_SLOT_EOTFVALIDENTRYNUM_LSB, 10));
    eotf_direct_round =
        1'(afl_desc_bits::get(image, base + D_SLOT_EOTFDIRECTROUND, D_SLOT_EOTFDIRECTROUND_LSB, 1));

    fitp_interp =
        1'(afl_desc_bits::get(image, base + D_SLOT_FITPLUTINTERP, D_SLOT_FITPLUTINTERP_LSB, 1));
    fitp_mirror =
        1'(afl_desc_bits::get(image, base + D_SLOT_FITPLUTMIRROR, D_SLOT_FITPLUTMIRROR_LSB, 1));
    fitp_tfsel =
        2'(afl_desc_bits::get(image, base + D_SLOT_FITPLUTTFSEL, D_SLOT_FITPLUTTFSEL_LSB, 2));
    bitp_interp =
        1'(afl_desc_bits::get(image, base + D_SLOT_BITPLUTINTERP, D_SLOT_BITPLUTINTERP_LSB, 1));
    bitp_mirror =
        1'(afl_desc_bits::get(image, base + D_SLOT_BITPLUTMIRROR, D_SLOT_BITPLUTMIRROR_LSB, 1));
    bitp_tfsel =
        2'(afl_desc_bits::get(image, base + D_SLOT_BITPLUTTFSEL, D_SLOT_BITPLUTTFSEL_LSB, 2));
    bitp_noise_threshold = 6'(afl_desc_bits::get(image, base + D_SLOT_BITPCSC1NOISETHRESHOLD,
                                                 D_SLOT_BITPCSC1NOISETHRESHOLD_LSB, 6));
    bitp_fp_scale =
        16'(afl_desc_bits::get(image, base + D_SLOT_BITPLUTFPSCALE, D_SLOT_BITPLUTFPSCALE_LSB, 16));
    fitp_fp_norm =
        32'(afl_desc_bits::get(image, base + D_SLOT_FITPLUTFPNORM, D_SLOT_FITPLUTFPNORM_LSB, 32));

    tone_interp = 1'(afl_desc_bits::get(image, base + D_SLOT_TONEMAPVSSLUTINTERP,
                                        D_SLOT_TONEMAPVSSLUTINTERP_LSB, 1));
    cc_mode = 2'(afl_desc_bits::get(image, base + D_SLOT_TONEMAPCCFACTORMODE,
                                    D_SLOT_TONEMAPCCFACTORMODE_LSB, 2));
    tone_valid = 11'(afl_desc_bits::get(image, base + D_SLOT_TONEMAPVALIDENTRYNUM,
                                        D_SLOT_TONEMAPVALIDENTRYNUM_LSB, 11));
    lt_end = 16'(afl_desc_bits::get(image, base + D_SLOT_TMO_LT_END, D_SLOT_TMO_LT_END_LSB, 16));
    mt_start =
        16'(afl_desc_bits::get(image, base + D_SLOT_TMO_MT_START, D_SLOT_TMO_MT_START_LSB, 16));
    mt_end = 16'(afl_desc_bits::get(image, base + D_SLOT_TMO_MT_END, D_SLOT_TMO_MT_END_LSB, 16));
    ht_start =
        16'(afl_desc_bits::get(image, base + D_SLOT_TMO_HT_START, D_SLOT_TMO_HT_START_LSB, 16));
    for (int unsigned r = 0; r < 3; r++) begin
      int unsigned offset = base + D_SLOT_TMO_LT_CC_WEIGHT0 + 4 * r;
      cc_weight0[r]   = 9'(afl_desc_bits::get(image, offset, D_SLOT_TMO_LT_CC_WEIGHT0_LSB, 9));
      cc_weight1[r]   = 9'(afl_desc_bits::get(image, offset, D_SLOT_TMO_LT_CC_WEIGHT1_LSB, 9));
      cc_threshold[r] = 8'(afl_desc_bits::get(image, offset, D_SLOT_TMO_LT_CC_THRESHOLD_LSB, 8));
    end

    afl_desc_bits::get_matrix(image, base + D_SLOT_FMTMATCOEFF, fmt_mat);
    afl_desc_bits::get_matrix(image, base + D_SLOT_FITPCSC0MATCOEFF, fitp_csc0);
    afl_desc_bits::get_matrix(image, base + D_SLOT_FITPCSC1MATCOEFF, fitp_csc1);
    afl_desc_bits::get_matrix(image, base + D_SLOT_BITPCSC0MATCOEFF, bitp_csc0);
    afl_desc_bits::get_matrix(image, base + D_SLOT_BITPCSC1MATCOEFF, bitp_csc1);
    eotf.addr = afl_desc_bits::get_address(image, base + D_SLOT_EOTFCURVEADDR);
    tone.addr = afl_desc_bits::get_address(image, base + D_SLOT_TONECURVEADDR);
  endfunction

endclass

// Output colour fields and the job's own curves
class afl_out_color;

  bit ocsc0_en;
  bit oetf_en;
  bit ocsc1_en;
  bit input_u16;
  bit clamp_en;
  bit [2:0] source = OUTHUB_OCSC0;

  bit [1:0] oetf_lut_mode;
  bit oetf_interp = 1'b1;
  bit oetf_mirror;
  bit oetf_direct_round;
  bit [5:0] oetf_noise_threshold;
  bit [31:0] oetf_fp_norm;

  int ocsc0[12];
  int ocsc1[12];
  bit [15:0] clamp_min[3];
  bit [15:0] clamp_max[3] = '{16'hFFFF, 16'hFFFF, 16'hFFFF};

  afl_curve oetf;
  afl_curve fitp;
  afl_curve bitp;

  function new();
    oetf = new("oetf", CURVE_ENTRIES);
    fitp = new("pq", CURVE_ENTRIES);
    bitp = new("inverse pq", CURVE_ENTRIES);
    afl_slot_color::set_identity(ocsc0);
    afl_slot_color::set_identity(ocsc1);
  endfunction

  function bit any_stage();
    return ocsc0_en | oetf_en | ocsc1_en | clamp_en;
  endfunction

  function bit loads_oetf();
    return oetf_en;
  endfunction

  function void place(afl_heap heap);
    oetf.place(heap);
    fitp.place(heap);
    bitp.place(heap);
  endfunction

  // The job's PQ curves are fetched when any enabled slot uses them
  function void load(afl_image image, bit uses_fitp, bit uses_bitp);
    if (loads_oetf()) oetf.load(image);
    if (uses_fitp) fitp.load(image);
    if (uses_bitp) bitp.load(image);
  endfunction

  function void add_guards(afl_axi_mem mem, string owner, bit uses_fitp, bit uses_bitp);
    if (loads_oetf()) oetf.add_guard(mem, owner);
    if (uses_fitp) fitp.add_guard(mem, owner);
    if (uses_bitp) bitp.add_guard(mem, owner);
  endfunction

  function void pack(ref bit [7:0] image[]);
    afl_desc_bits::put(image, D_OUT_OCSC0MATRIXEN, D_OUT_OCSC0MATRIXEN_LSB, 1, ocsc0_en);
    afl_desc_bits::put(image, D_OUT_OETFEN, D_OUT_OETFEN_LSB, 1, oetf_en);
    afl_desc_bits::put(image, D_OUT_OCSC1MATRIXEN, D_OUT_OCSC1MATRIXEN_LSB, 1, ocsc1_en);
    afl_desc_bits::put(image, D_OUT_OUTGINPUTU16, D_OUT_OUTGINPUTU16_LSB, 1, input_u16);
    afl_desc_bits::put(image, D_OUT_OUTGCLAMPEN, D_OUT_OUTGCLAMPEN_LSB, 1, clamp_en);
    afl_desc_bits::put(image, D_OUT_OUTGSRCSEL, D_OUT_OUTGSRCSEL_LSB, 3, source);
    afl_desc_bits::put(image, D_OUT_OETFVSSLUTMODE, D_OUT_OETFVSSLUTMODE_LSB, 2, oetf_lut_mode);
    afl_desc_bits::put(image, D_OUT_OETFVSSLUTINTERP, D_OUT_OETFVSSLUTINTERP_LSB, 1, oetf_interp);
    afl_desc_bits::put(image, D_OUT_OETFVSSLUTMIRROR, D_OUT_OETFVSSLUTMIRROR_LSB, 1, oetf_mirror);
    afl_desc_bits::put(image, D_OUT_OETFDIRECTROUND, D_OUT_OETFDIRECTROUND_LSB, 1,
                       oetf_direct_round);
    afl_desc_bits::put(image, D_OUT_OETFNOISETHRESHOLD, D_OUT_OETFNOISETHRESHOLD_LSB, 6,
                       oetf_noise_threshold);
    afl_desc_bits::put(image, D_OUT_OETFFPNORM, D_OUT_OETFFPNORM_LSB, 32, oetf_fp_norm);
    afl_desc_bits::put_matrix(image, D_OUT_OCSC0MATCOEFF, ocsc0);
    afl_desc_bits::put_matrix(image, D_OUT_OCSC1MATCOEFF, ocsc1);
    for (int unsigned c = 0; c < 3; c++) begin
      afl_desc_bits::put(image, D_OUT_OUTGCLAMPRMIN + 4 * c, D_OUT_OUTGCLAMPRMIN_LSB, 16,
                         clamp_min[c]);
      afl_desc_bits::put(image, D_OUT_OUTGCLAMPRMAX + 4 * c, D_OUT_OUTGCLAMPRMAX_LSB, 16,
                         clamp_max[c]);
    end
    afl_desc_bits::put_address(image, D_OUT_OETFCURVEADDR, oetf.addr);
    afl_desc_bits::put_address(image, D_OUT_FITPCURVEADDR, fitp.addr);
    afl_desc_bits::put_address(image, D_OUT_BITPCURVEADDR, bitp.addr);
  endfunction

  function void unpack(ref bit [7:0] image[]);
    ocsc0_en = 1'(afl_desc_bits::get(image, D_OUT_OCSC0MATRIXEN, D_OUT_OCSC0MATRIXEN_LSB, 1));
    oetf_en = 1'(afl_desc_bits::get(image, D_OUT_OETFEN, D_OUT_OETFEN_LSB, 1));
    ocsc1_en = 1'(afl_desc_bits::get(image, D_OUT_OCSC1MATRIXEN, D_OUT_OCSC1MATRIXEN_LSB, 1));
    input_u16 = 1'(afl_desc_bits::get(image, D_OUT_OUTGINPUTU16, D_OUT_OUTGINPUTU16_LSB, 1));
    clamp_en = 1'(afl_desc_bits::get(image, D_OUT_OUTGCLAMPEN, D_OUT_OUTGCLAMPEN_LSB, 1));
    source = 3'(afl_desc_bits::get(image, D_OUT_OUTGSRCSEL, D_OUT_OUTGSRCSEL_LSB, 3));
    oetf_lut_mode =
        2'(afl_desc_bits::get(image, D_OUT_OETFVSSLUTMODE, D_OUT_OETFVSSLUTMODE_LSB, 2));
    oetf_interp =
        1'(afl_desc_bits::get(image, D_OUT_OETFVSSLUTINTERP, D_OUT_OETFVSSLUTINTERP_LSB, 1));
    oetf_mirror =
        1'(afl_desc_bits::get(image, D_OUT_OETFVSSLUTMIRROR, D_OUT_OETFVSSLUTMIRROR_LSB, 1));
    oetf_direct_round =
        1'(afl_desc_bits::get(image, D_OUT_OETFDIRECTROUND, D_OUT_OETFDIRECTROUND_LSB, 1));
    oetf_noise_threshold =
        6'(afl_desc_bits::get(image, D_OUT_OETFNOISETHRESHOLD, D_OUT_OETFNOISETHRESHOLD_LSB, 6));
    oetf_fp_norm = 32'(afl_desc_bits::get(image, D_OUT_OETFFPNORM, D_OUT_OETFFPNORM_LSB, 32));
    afl_desc_bits::get_matrix(image, D_OUT_OCSC0MATCOEFF, ocsc0);
    afl_desc_bits::get_matrix(image, D_OUT_OCSC1MATCOEFF, ocsc1);
    for (int unsigned c = 0; c < 3; c++) begin
      clamp_min[c] =
          16'(afl_desc_bits::get(image, D_OUT_OUTGCLAMPRMIN + 4 * c, D_OUT_OUTGCLAMPRMIN_LSB, 16));
      clamp_max[c] =
          16'(afl_desc_bits::get(image, D_OUT_OUTGCLAMPRMAX + 4 * c, D_OUT_OUTGCLAMPRMAX_LSB, 16));
    end
    oetf.addr = afl_desc_bits::get_address(image, D_OUT_OETFCURVEADDR);
    fitp.addr = afl_desc_bits::get_address(image, D_OUT_FITPCURVEADDR);
    bitp.addr = afl_desc_bits::get_address(image, D_OUT_BITPCURVEADDR);
  endfunction

endclass
