// Resampler model and the per-pixel source path

localparam int COMP_MIN = -524288;
localparam int COMP_MAX = 524287;
localparam int WIDE_CLAMP_MIN = -98303;
localparam int WIDE_CLAMP_MAX = 163837;
localparam int unsigned BANDS = 3;
localparam string COEF_TABLE_FILE = "doc/rsmp_coef_tables.rst.inc";

// Exponent offset of an FP16 2D convolution result, F S 2^(E - offset - L)
localparam int CONV_HALF_OFFSET = 37;

class afl_ref_filter;

  // Default 5- and 10-tap sets per band (1:1, 2:1, 4:1), read from the specification's tables
  static shortint five[BANDS][PHASES][5];
  static shortint ten[BANDS][PHASES][10];
  static bit defaults_loaded = 1'b0;

  // Whitespace-separated signed integers of a line; stops at the first word that is not one
  static function int numbers(string line, output int values[12]);
    int count = 0;
    int position = 0;
    while (position < line.len() && count < 12) begin
      int start;
      while (position < line.len() && (line[position] == " " || line[position] == "\n" ||
                                       line[position] == "\t" || line[position] == "\r"))
      position++;
      if (position >= line.len()) break;
      start = position;
      while (position < line.len() && line[position] != " " && line[position] != "\n" &&
             line[position] != "\t" && line[position] != "\r")
      position++;
      for (int i = start; i < position; i++)
      if (!(line[i] inside {["0" : "9"]} || (i == start && line[i] == "-"))) return count;
      if (line[start] == "-") values[count++] = -line.substr(start + 1, position - 1).atoi();
      else values[count++] = line.substr(start, position - 1).atoi();
    end
    return count;
  endfunction

  static function bit has(string line, string text);
    for (int i = 0; i + text.len() <= line.len(); i++)
    if (line.substr(i, i + text.len() - 1) == text) return 1'b1;
    return 1'b0;
  endfunction

  static function void load_defaults();
    int file;
    string line;
    int taps = 0;
    int band = 0;
    int rows = 0;
    int values[12];
    int count;
    if (defaults_loaded) return;
    file = $fopen(COEF_TABLE_FILE, "r");
    if (file == 0) begin
      afl_log::error("model", {"cannot open ", COEF_TABLE_FILE});
      return;
    end
    while ($fgets(
        line, file
    ) > 0) begin
      if (has(line, ".. table:: Default")) begin
        taps = has(line, "10-tap") ? 10 : 5;
        band = has(line, "band 1:1") ? 0 : has(line, "band 2:1") ? 1 : 2;
        continue;
      end
      count = numbers(line, values);
      if (count != taps + 1 || values[0] < 0 || values[0] >= PHASES) continue;
      for (int k = 0; k < taps; k++)
      if (taps == 5) five[band][values[0]][k] = shortint'(values[k+1]);
      else ten[band][values[0]][k] = shortint'(values[k+1]);
      rows++;
    end
    $fclose(file);
    if (rows != 2 * BANDS * PHASES)
      afl_log::error(
          "model", $sformatf(
          "%s: %0d coefficient rows, expected %0d", COEF_TABLE_FILE, rows, 2 * BANDS * PHASES));
    defaults_loaded = 1'b1;
  endfunction

  static function int s10(int field);
    bit [9:0] bits = 10'(field);
    return int'($signed(bits));
  endfunction

  static function int sat20(longint value);
    if (value > COMP_MAX) return COMP_MAX;
    if (value < COMP_MIN) return COMP_MIN;
    return int'(value);
  endfunction

  static function int clamp(int value, int low, int high);
    return value < low ? low : value > high ? high : value;
  endfunction

  static function longint floor_div_pow2(longint value, int bits);
    return value >>> bits;
  endfunction

  // ------------------------------------------------------------------
  // Coefficients

  static function int band(bit [31:0] step);
    if (step <= 32'h1_0000) return 0;
    if (step <= 32'h2_0000) return 1;
    return 2;
  endfunction

  // Polyphase coefficients of one axis and phase
  static function void poly_coeff(afl_job job, afl_slot_cfg slot, bit vertical, int taps, int phase,
                                  output int coeff[10]);
    int axis_band = band(vertical ? slot.step_y : slot.step_x);
    foreach (coeff[k]) coeff[k] = 0;
    if (job.filter.filter_override) begin
      for (int k = 0; k < taps; k++)
      coeff[k] = s10(slot.geom.coeff[(vertical?PHASES : 0)+phase][k]);
      return;
    end
    load_defaults();
    case (taps)
      2: begin
        coeff[0] = 256 - 8 * phase;
        coeff[1] = 8 * phase;
      end
      5: for (int k = 0; k < 5; k++) coeff[k] = five[axis_band][phase][k];
      10: for (int k = 0; k < 10; k++) coeff[k] = ten[axis_band][phase][k];
      default: ;
    endcase
  endfunction

  static function void ldc_coeff(afl_job job, int phase, output int coeff[10]);
    foreach (coeff[k]) coeff[k] = 0;
    for (int k = 0; k < 4; k++)
    coeff[k] = phase <= 16 ? s10(job.filter.ldc[phase][k]) : s10(job.filter.ldc[32-phase][3-k]);
  endfunction

  // ------------------------------------------------------------------
  // Tap sums

  static function int tap_sum_fixed(int taps, int coeff[10], int samples[10]);
    longint sum = 0;
    for (int k = 0; k < taps; k++) sum += longint'(coeff[k]) * samples[k];
    return sat20(floor_div_pow2(sum + 128, 8));
  endfunction

  static function bit [15:0] round_signed(longint value, int scale);
    if (value < 0) return afl_fp16::round_scaled(1'b1, longint'(-value), scale);
    return afl_fp16::round_scaled(1'b0, longint'(value), scale);
  endfunction

  static function int biased_exponent(bit [15:0] h);
    return h[14:10] == 0 ? 1 : int'(h[14:10]);
  endfunction

  // A = floor(sign m 2^(4 - (E - e)))
  static function longint aligned(bit [15:0] h, int top);
    longint m = h[14:10] == 0 ? longint'(h[9:0]) : longint'({1'b1, h[9:0]});
    longint value = h[15] ? -m : m;
    int shift = 4 - (top - biased_exponent(h));
    return shift >= 0 ? value <<< shift : value >>> (-shift);
  endfunction

  // Special values of a tap set: 0 none, else the result; top is E of the finite taps
  static function bit [15:0] specials(int taps, int coeff[10], int samples[10], output bit special,
                                      output int top, output bit any);
    bit nan = 1'b0;
    bit positive = 1'b0;
    bit negative = 1'b0;
    special = 1'b0;
    top = 1;
    any = 1'b0;
    for (int k = 0; k < taps; k++) begin
      bit [15:0] h = 16'(samples[k]);
      if (coeff[k] == 0) continue;
      any = 1'b1;
      if (afl_fp16::is_nan(h)) nan = 1'b1;
      else if (afl_fp16::is_inf(h)) begin
        if (h[15] ^ (coeff[k] < 0)) negative = 1'b1;
        else positive = 1'b1;
      end else if (biased_exponent(h) > top) top = biased_exponent(h);
    end
    special = nan || positive || negative;
    if (nan || (positive && negative)) return 16'h7E00;
    if (positive) return 16'h7C00;
    if (negative) return 16'hFC00;
    return 16'h0000;
  endfunction

  static function longint block_sum(int taps, int coeff[10], int samples[10], int top);
    longint sum = 0;
    for (int k = 0; k < taps; k++)
    if (coeff[k] != 0) sum += longint'(coeff[k]) * aligned(16'(samples[k]), top);
    return sum;
  endfunction

  static function bit [15:0] tap_sum_half(int taps, int coeff[10], int samples[10]);
    bit special;
    bit any;
    int top;
    bit [15:0] result = specials(taps, coeff, samples, special, top, any);
    if (!any) return 16'h0000;
    if (special) return result;
    return round_signed(block_sum(taps, coeff, samples, top), top - 37);
  endfunction

  static function int tap_sum(bit half, int taps, int coeff[10], int samples[10]);
    if (half) return int'(tap_sum_half(taps, coeff, samples));
    return tap_sum_fixed(taps, coeff, samples);
  endfunction

  // ------------------------------------------------------------------
  // 2D convolution and edge enhancement of one component

  static function int conv_coeff(afl_job job, int a, int b);
    int ax = a < 0 ? -a : a;
    int by = b < 0 ? -b : b;
    int index[3][3] = '{'{0, 1, 3}, '{1, 2, 4}, '{3, 4, 5}};
    return s10(job.filter.conv[index[ax][by]]);
  endfunction

  static function int conv_fixed(afl_job job, int samples[25], int centre, bit enhance);
    longint sum = 0;
    int shift = 8 + int'(job.filter.log2_coeff_sum);
    int g;
    longint low = longint'(job.filter.thresh_low) * 16;
    longint high = longint'(job.filter.thresh_high) * 16;
    longint d;
    for (int k = 0; k < 25; k++)
    sum += longint'(conv_coeff(job, k % 5 - 2, k / 5 - 2)) * samples[k];
    g = sat20(
        floor_div_pow2(
            longint'(job.filter.adjust_factor) * sum + (longint'(1) << (shift - 1)), shift)
    );
    if (!enhance) return g;
    d = edge_delta(g, low, high, job.filter.thresh_high == 0);
    return sat20(longint'(centre) + d);
  endfunction

  static function longint edge_delta(longint g, longint low, longint high, bit unlimited);
    longint magnitude = g < 0 ? -g : g;
    if (magnitude < low) return 0;
    if (unlimited) return g;
    if (g > high) return high;
    if (g < -high) return -high;
    return g;
  endfunction

  static function int conv_half(afl_job job, int samples[25], int centre, bit enhance);
    int coeff[10];
    int values[10];
    int top = 1;
    bit nan = 1'b0;
    bit positive = 1'b0;
    bit negative = 1'b0;
    bit any = 1'b0;
    longint sum = 0;
    longint g;
    longint d;
    int scale;
    int log2_sum = int'(job.filter.log2_coeff_sum);

    // special values and E over the taps, and the center when it is added back
    for (int k = 0; k < 26; k++) begin
      int c = k < 25 ? conv_coeff(job, k % 5 - 2, k / 5 - 2) : 1;
      bit [15:0] h = 16'(k < 25 ? samples[k] : centre);
      if (c == 0 || (k == 25 && !enhance)) continue;
      any = 1'b1;
      if (afl_fp16::is_nan(h)) nan = 1'b1;
      else if (afl_fp16::is_inf(h)) begin
        if (h[15] ^ (c < 0)) negative = 1'b1;
        else positive = 1'b1;
      end else if (biased_exponent(h) > top) top = biased_exponent(h);
    end
    if (!any) return 0;
    if (nan || (positive && negative)) return 16'h7E00;
    if (positive) return 16'h7C00;
    if (negative) return 16'hFC00;

    for (int k = 0; k < 25; k++) begin
      int c = conv_coeff(job, k % 5 - 2, k / 5 - 2);
      if (c != 0) sum += longint'(c) * aligned(16'(samples[k]), top);
    end

    // g = F S 2^scale exactly; thresholds and the center in the same unit
    g = longint'(job.filter.adjust_factor) * sum;
    scale = top - CONV_HALF_OFFSET - log2_sum;
    if (!enhance) return int'(round_signed(g, scale));

    // Above 2^-12 a unit of g is coarser than the thresholds' 1/4096, so we move g to that unit to
    // keep the comparison and the clip exact.
    if (scale > -12) begin
      g = g <<< (scale + 12);
      scale = -12;
    end
    d = edge_delta(
        g,
        scaled_threshold(
            job.filter.thresh_low, scale
        ),
        scaled_threshold(
            job.filter.thresh_high, scale
        ),
        job.filter.thresh_high == 0
    );
    return int'(round_signed((aligned(16'(centre), top) <<< (top - 29 - scale)) + d, scale));
  endfunction

  // threshold / 4096 in units of 2^scale, for scale at most -12
  static function longint scaled_threshold(bit [11:0] threshold, int scale);
    return longint'(threshold) <<< (-12 - scale);
  endfunction

endclass

// Source components of one destination pixel of a slot
class afl_ref_source;

  afl_job job;
  afl_codes_t pixels[longint];

  function void start(afl_job job);
    this.job = job;
    pixels.delete();
  endfunction

  function int slot_index(afl_slot_cfg slot);
    foreach (job.slots[s]) if (job.slots[s] == slot) return s;
    return 0;
  endfunction

  // Unpacked pixel at a column and row already clamped to the source box
  function void tap(afl_ref_model model, afl_image image, afl_slot_cfg slot, int index, int column,
                    int row, output afl_codes_t codes);
    longint key = (longint'(index) << 48) | (longint'(row) << 24) | longint'(column);
    if (!pixels.exists(key)) begin
      model.unpack(image, slot, column, row, codes);
      pixels[key] = codes;
    end
    codes = pixels[key];
  endfunction

  static function int first_column(afl_slot_cfg slot);
    return int'(slot.src_left >> 16);
  endfunction

  static function int last_column(afl_slot_cfg slot);
    return int'((longint'(slot.src_right) + 65535) >> 16) - 1;
  endfunction

  static function int first_row(afl_slot_cfg slot);
    return int'(slot.src_top >> 16);
  endfunction

  static function int last_row(afl_slot_cfg slot);
    return int'((longint'(slot.src_bottom) + 65535) >> 16) - 1;
  endfunction

  // The rectangle's edges sit half a pixel before the centres that p and sx count from, so the
  // test is on the point moved by 0x8000.
  static function bit outside(afl_slot_cfg slot, longint px, longint py);
    longint edge_x = px + 64'sh8000;
    longint edge_y = py + 64'sh8000;
    return edge_x < longint'(slot.src_left) || edge_x >= longint'(slot.src_right) ||
        edge_y < longint'(slot.src_top) || edge_y >= longint'(slot.src_bottom);
  endfunction

  // Tap positions of one axis: first tap and count, or the 1-tap choice
  static function void axis_taps(int whole, int phase, int taps, bit single, bit warp,
                                 output int first, output int count);
    if (single) begin
      first = whole + (phase >= 16 ? 1 : 0);
      count = 1;
    end else if (warp) begin
      first = whole - 1;
      count = 4;
    end else begin
      first = whole - (taps - 1) / 2;
      count = taps;
    end
  endfunction

  function void sample (afl_ref_model model, afl_image image, afl_slot_cfg slot, int x, int y,
                        output afl_codes_t codes, output bit fill);
    bit half = slot.format == FMT_RGBA16F;
    bit warp = slot.geo_mode != GEO_SCALE;
    int index = slot_index(slot);
    int along_x;
    int along_y;
    longint px;
    longint py;
    int column;
    int row;
    int phase_x;
    int phase_y;
    int first_x;
    int first_y;
    int count_x;
    int count_y;
    int coeff_x[10];
    int coeff_y[10];
    afl_codes_t block[10][10];
    int samples[10];
    int rows[10];
    bit single_x;
    bit single_y;

    foreach (codes[c]) codes[c] = 0;
    fill = 1'b0;

    // source position
    if (!warp) begin
      afl_ref_geom::scale_offsets(slot, x, y, along_x, along_y);
      px = afl_ref_geom::scale_position(slot.src_left, slot.step_x, along_x);
      py = afl_ref_geom::scale_position(slot.src_top, slot.step_y, along_y);
    end else begin
      if (slot.geo_mode == GEO_MATRIX) begin
        if (!afl_ref_geom::matrix_position(slot, x, y, px, py)) begin
          fill = 1'b1;
          return;
        end
      end else begin
        afl_ref_geom::mesh_position(slot, x, y, px, py);
      end
      px -= 64'sh8000;
      py -= 64'sh8000;
    end
    fill = slot.src_mask_fill && outside(slot, px, py);
    if (fill) return;
    if (warp) begin
      px += 64'sh400;
      py += 64'sh400;
    end
    column  = int'(px >>> 16);
    row     = int'(py >>> 16);
    phase_x = int'((px >> 11) & 31);
    phase_y = int'((py >> 11) & 31);

    if (slot.filter_mode == FILTER_CONV && !warp) begin
      conv(model, image, slot, index, column, row, codes);
      clamp_output(slot, half, codes);
      return;
    end

    // taps and coefficients of each axis
    single_x = slot.filter_bypass || (!warp && slot.filter_length_x == TAPS_1);
    single_y = slot.filter_bypass || (!warp && slot.filter_length_y == TAPS_1);
    axis_taps(column, phase_x, filter_taps(slot.filter_length_x), single_x, warp, first_x, count_x);
    axis_taps(row, phase_y, filter_taps(slot.filter_length_y), single_y, warp, first_y, count_y);
    if (warp) begin
      afl_ref_filter::ldc_coeff(job, phase_x, coeff_x);
      afl_ref_filter::ldc_coeff(job, phase_y, coeff_y);
    end else begin
      afl_ref_filter::poly_coeff(job, slot, 1'b0, count_x, phase_x, coeff_x);
      afl_ref_filter::poly_coeff(job, slot, 1'b1, count_y, phase_y, coeff_y);
    end

    for (int j = 0; j < count_y; j++)
    for (int k = 0; k < count_x; k++)
    tap(model, image, slot, index, afl_ref_filter::clamp(
        first_x + k, first_column(slot), last_column(slot)), afl_ref_filter::clamp(
        first_y + j, first_row(slot), last_row(slot)), block[j][k]);

    // horizontal pass per tap row, then vertical
    for (int c = 0; c < 4; c++) begin
      for (int j = 0; j < count_y; j++) begin
        for (int k = 0; k < count_x; k++) samples[k] = block[j][k][c];
        rows[j] = count_x == 1 ? samples[0] :
            afl_ref_filter::tap_sum(half, count_x, coeff_x, samples);
      end
      codes[c] = count_y == 1 ? rows[0] : afl_ref_filter::tap_sum(half, count_y, coeff_y, rows);
    end
    clamp_output(slot, half, codes);
  endfunction

  function void conv(afl_ref_model model, afl_image image, afl_slot_cfg slot, int index, int column,
                     int row, output afl_codes_t codes);
    afl_codes_t block[25];
    int samples[25];
    bit half = slot.format == FMT_RGBA16F;

    // Bypass reads the center tap alone, so only that pixel may raise the UNPACK warnings.
    for (int k = 0; k < 25; k++)
    if (!slot.filter_bypass || k == 12)
      tap(model, image, slot, index, afl_ref_filter::clamp(
          column + k % 5 - 2, first_column(slot), last_column(slot)), afl_ref_filter::clamp(
          row + k / 5 - 2, first_row(slot), last_row(slot)), block[k]);
    for (int c = 0; c < 4; c++) begin
      bit enhance = c < 3 && job.filter.edge_enhance_en[c];
      foreach (samples[k]) samples[k] = block[k][c];
      if (slot.filter_bypass) codes[c] = samples[12];
      else if (half) codes[c] = afl_ref_filter::conv_half(job, samples, samples[12], enhance);
      else codes[c] = afl_ref_filter::conv_fixed(job, samples, samples[12], enhance);
    end
  endfunction

  static function void clamp_output(afl_slot_cfg slot, bit half, ref afl_codes_t codes);
    if (half) return;
    foreach (codes[c])
    codes[c] = slot.geom.pxlg_clamp ? afl_ref_filter::clamp(codes[c], 0, 65535) :
        afl_ref_filter::clamp(codes[c], WIDE_CLAMP_MIN, WIDE_CLAMP_MAX);
  endfunction

endclass
