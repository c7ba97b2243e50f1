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

  static bit [15:0] code_cache[int];

  function void start_job();
    warn_fitp_csc0 = 3'b000;
    warn_bitp_csc1 = 3'b000;
    warn_ocsc0 = 3'b000;
    warn_output = 3'b000;
  endfunction

  // ------------------------------------------------------------------
  // Segmented LUT lane

  // Entry index and fraction of input t in [0, 65535] for one channel's layout
  static function void locate(afl_curve curve, int unsigned channel, int unsigned t,
                              output int unsigned index, output int unsigned fraction);
    int unsigned segment = (t >> 12) & 15;
    int unsigned offset = t & 12'hFFF;
    int unsigned base = 0;
    int unsigned scaled;
    for (int unsigned k = 0; k < segment; k++) base += 1 << curve.lns[channel][k];
    scaled = offset << curve.lns[channel][segment];
    index = base + (scaled >> 12);
    fraction = scaled & 12'hFFF;
  endfunction

  // Entry value with interpolation, the last valid entry and mirroring
  static function int lookup(afl_curve curve, int unsigned channel, int t, int unsigned valid,
                             bit interp, bit mirror);
    bit negative = t < 0;
    int magnitude = negative ? -t : t;
    int unsigned index;
    int unsigned fraction;
    int unsigned last = valid == 0 ? 0 : valid - 1;
    int first_value;
    int next_value;
    int result;
    if (negative && !mirror) magnitude = 0;
    if (magnitude > 65535) magnitude = 65535;
    if (last >= curve.size) last = curve.size - 1;
    locate(curve, channel, magnitude, index, fraction);
    first_value = int'(curve.value[channel][index > last ? last : index]);
    next_value = int'(curve.value[channel][index + 1 > last ? last : index + 1]);
    result = first_value;
    if (interp) result = first_value + (((next_value - first_value) * int'(fraction) + 2048) >>> 12);
    return negative && mirror ? -result : result;
  endfunction

  // ------------------------------------------------------------------
  // Conversions

  // RNE(c / 65535) as FP16 for any signed code
  static function bit [15:0] from_code(int code);
    bit [15:0] half;
    if (code_cache.exists(code)) return code_cache[code];
    half = afl_fp16::round_ratio(longint'(code < 0 ? -code : code), 65535);
    if (code < 0) half[15] = 1'b1;
    code_cache[code] = half;
    return half;
  endfunction

  // ------------------------------------------------------------------
  // Input colour of one source pixel

  function void in_color(afl_slot_cfg slot, afl_codes_t codes, output afl_rgba_t pixel);
    bit half_source = slot.format == FMT_RGBA16F;
    for (int c = 0; c < 4; c++) pixel[c] = half_source ? 16'(codes[c]) : from_code(codes[c]);
  endfunction

endclass
