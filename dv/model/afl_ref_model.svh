// Transaction-level model of one job: which output bytes it writes and their values

typedef bit [15:0] afl_rgba_t[4];

// Source components: signed codes where 65535 is 1.0, or FP16 bit patterns
typedef int afl_codes_t[4];

// Quantized V, Y, U codes of one output pixel, in the R, G, B order of the components
typedef int unsigned afl_yuv_codes_t[3];

class afl_ref_model;

  // Warning flags the last job should have raised, {NaN, -Inf, +Inf} per stage
  bit [2:0] warn_unpack;
  bit [2:0] warn_blender;
  int unsigned unsupported = 0;
  afl_ref_color color = new();
  afl_ref_source sampler = new();

  // Memory coordinates of the pixel being formatted, for the rounding noise,
  // and its codes when the output is YUV
  int unsigned out_column;
  int unsigned out_row;
  bit [15:0] out_seed;
  afl_yuv_codes_t yuv_codes;

  // Composed pixels by y * 65536 + x, for TNR
  bit keep_composed;
  afl_rgba_t composed[int];

  static function bit [2:0] flags(bit [15:0] h);
    if (afl_fp16::is_nan(h)) return 3'b100;
    if (afl_fp16::is_inf(h)) return h[15] ? 3'b010 : 3'b001;
    return 3'b000;
  endfunction

  static function bit inside_rect(int x, int y, int left, int top, int right, int bottom);
    return x >= left && x < right && y >= top && y < bottom;
  endfunction

  static function bit [15:0] read16(afl_image image, afl_addr_t address);
    return {image.read(afl_addr_t'(address + 1)), image.read(address)};
  endfunction

  // Widening of an n-bit sample
  static function bit [15:0] widen(int unsigned value, int unsigned bits, bit replicate);
    bit [31:0] wide = value << (16 - bits);
    if (!replicate) return wide[15:0];
    for (int shift = 16 - 2 * bits; shift > -int'(bits); shift -= bits)
    wide |= shift >= 0 ? value << shift : value >> (-shift);
    return wide[15:0];
  endfunction

  function void unpack(afl_image image, afl_slot_cfg slot, int column, int row,
                       output afl_codes_t pixel);
    afl_addr_t address = afl_addr_t'(slot.plane_addr[0] + longint'(row) * slot.plane_pitch[0] +
                                     longint'(column) * format_bytes(
        slot.format
    ));
    bit replicate = slot.bit_pad_mode != 2'd1;
    bit [31:0] word;
    if (format_is_argb8(slot.format)) begin
      for (int c = 0; c < 4; c++)
      pixel[c] = int'(widen(image.read(afl_addr_t'(address + argb8_lane(slot.format, c))), 8,
                            replicate));
    end else if (slot.format == FMT_A2R10G10B10) begin
      word = {
        image.read(afl_addr_t'(address + 3)),
        image.read(afl_addr_t'(address + 2)),
        image.read(afl_addr_t'(address + 1)),
        image.read(address)
      };
      pixel[0] = int'(widen(word[29:20], 10, replicate));
      pixel[1] = int'(widen(word[19:10], 10, replicate));
      pixel[2] = int'(widen(word[9:0], 10, replicate));
      pixel[3] = int'(widen(word[31:30], 2, replicate));
    end else if (slot.format == FMT_RGBA16F) begin
      for (int c = 0; c < 4; c++) begin
        bit [15:0] raw = read16(image, afl_addr_t'(address + 2 * c));
        warn_unpack |= flags(raw);
        pixel[c] = int'(afl_fp16::special(raw, slot.fp16_mode));
      end
    end else if (afl_yuv_format::is_yuv(slot.format)) begin
      afl_ref_yuv::unpack(image, slot, column, row, pixel);
    end else begin
      unsupported++;
      foreach (pixel[c]) pixel[c] = 0;
    end
  endfunction

  // Source pixel for destination (x, y); fill marks a lane outside the source
  function void sample (afl_image image, afl_slot_cfg slot, int x, int y, output afl_rgba_t pixel,
                        output bit fill);
    afl_codes_t codes;
    sampler.sample(this, image, slot, x, y, codes, fill);
    color.in_color(slot, codes, pixel);
  endfunction

  // ------------------------------------------------------------------
  // Blender

  function void blend(afl_slot_cfg slot, afl_rgba_t source, bit fill, ref afl_rgba_t destination);
    bit [16:0] k1 = afl_fp16::widen(slot.k1);
    bit [16:0] k2 = afl_fp16::widen(slot.k2);
    bit [16:0] source_alpha;
    bit [16:0] destination_alpha;
    bit [16:0] k1_source_alpha;
    bit [16:0] k1_destination_alpha;
    bit [16:0] fs_c;
    bit [16:0] fd_c;
    bit [16:0] fs_a;
    bit [16:0] fd_a;
    bit [15:0] result;
    afl_rgba_t overrides = '{
        slot.override_r,
        slot.override_g,
        slot.override_b,
        afl_fp16::from_u016(slot.override_a)
    };

    for (int c = 0; c < 4; c++) if (fill || slot.use_override[c]) source[c] = overrides[c];

    source_alpha = afl_fp16::alpha16(source[3]);
    destination_alpha = afl_fp16::alpha16(destination[3]);
    k1_source_alpha = afl_fp16::factor_mul(k1, source_alpha);
    k1_destination_alpha = afl_fp16::factor_mul(k1, destination_alpha);

    case (slot.src_fact_c)
      SRC_C_K1: fs_c = k1;
      SRC_C_K1_DST_A: fs_c = k1_destination_alpha;
      SRC_C_ONE_MINUS_K1_DST_A: fs_c = 65536 - k1_destination_alpha;
      SRC_C_K1_SRC_A: fs_c = k1_source_alpha;
      default: fs_c = 0;
    endcase
    case (slot.dst_fact_c)
      DST_C_K1: fd_c = k1;
      DST_C_K2: fd_c = k2;
      DST_C_K1_DST_A: fd_c = k1_destination_alpha;
      DST_C_ONE_MINUS_K1_DST_A: fd_c = 65536 - k1_destination_alpha;
      DST_C_ONE_MINUS_K1_SRC_A: fd_c = 65536 - k1_source_alpha;
      DST_C_ONE: fd_c = 65536;
      default: fd_c = 0;
    endcase
    case (slot.src_fact_a)
      SRC_A_K1: fs_a = k1;
      SRC_A_K2: fs_a = k2;
      SRC_A_ONE_MINUS_K1_DST_A: fs_a = 65536 - k1_destination_alpha;
      default: fs_a = 0;
    endcase
    case (slot.dst_fact_a)
      DST_A_K2: fd_a = k2;
      DST_A_ONE_MINUS_K1_SRC_A: fd_a = 65536 - k1_source_alpha;
      DST_A_ONE: fd_a = 65536;
      default: fd_a = 0;
    endcase

    for (int c = 0; c < 4; c++) begin
      if (slot.mask[c]) continue;
      result = c == 3 ? afl_fp16::blend(fs_a, source[c], fd_a, destination[c]) :
          afl_fp16::blend(fs_c, source[c], fd_c, destination[c]);
      warn_blender |= flags(result);
      destination[c] = result;
    end
  endfunction

  // Fill-alpha value of a pixel that slot AlphaFillSlot blends
  static function bit [15:0] fill_alpha(afl_slot_cfg slot, afl_rgba_t source, bit fill);
    bit [15:0] alpha = (fill || slot.use_override[3]) ? afl_fp16::from_u016(
        slot.override_a
    ) : source[3];
    bit [16:0] scaled = afl_fp16::factor_mul(afl_fp16::widen(slot.k1), afl_fp16::alpha16(alpha));
    return afl_fp16::round_scaled(1'b0, longint'(scaled), -16);
  endfunction

  // ------------------------------------------------------------------
  // Output formatter

  // n-bit code of an FP16 value or a U0.16 code, component c, at the current pixel
  function int unsigned half_code(bit [15:0] h, int unsigned bits, bit [1:0] mode, int c);
    if (mode == 2'd3)
      return afl_out_layout::stochastic_half(
          h, bits, afl_out_layout::noise(out_seed, out_column, out_row, c)
      );
    return afl_fp16::to_code(h, bits, mode);
  endfunction

  function int unsigned fixed_code(longint value, int unsigned bits, bit [1:0] mode, int c);
    if (mode == 2'd3)
      return afl_out_layout::stochastic_code(
          value, bits, afl_out_layout::noise(out_seed, out_column, out_row, c)
      );
    return afl_ref_color::fixed_code(value, bits, mode);
  endfunction

  function void format_pixel(afl_job job, afl_rgba_t pixel, output bit [7:0] bytes[8],
                             output bit [7:0] alpha_lanes);
    bit [31:0] word;
    alpha_lanes = 8'h00;
    foreach (bytes[i]) bytes[i] = 8'h00;
    if (format_is_argb8(job.out_format)) begin
      for (int c = 0; c < 4; c++)
      bytes[argb8_lane(job.out_format, c)] = 8'(half_code(pixel[c], 8, job.round_mode, c));
      alpha_lanes[argb8_lane(job.out_format, 3)] = 1'b1;
    end else if (job.out_format == FMT_A2R10G10B10) begin
      word = {
        2'(half_code(pixel[3], 2, job.round_mode, 3)),
        10'(half_code(pixel[0], 10, job.round_mode, 0)),
        10'(half_code(pixel[1], 10, job.round_mode, 1)),
        10'(half_code(pixel[2], 10, job.round_mode, 2))
      };
      for (int i = 0; i < 4; i++) bytes[i] = word[8*i+:8];
      alpha_lanes[3] = 1'b1;
    end else if (job.out_format == FMT_RGBA16F) begin
      for (int c = 0; c < 4; c++) begin
        bit [15:0] half = afl_fp16::special(pixel[c], job.out_fp16_mode);
        bytes[2*c]   = half[7:0];
        bytes[2*c+1] = half[15:8];
      end
      alpha_lanes[7:6] = 2'b11;
    end else if (afl_yuv_format::is_yuv(job.out_format)) begin
      for (int c = 0; c < 3; c++)
      yuv_codes[c] = half_code(pixel[c], afl_yuv_format::depth(job.out_format), job.round_mode, c);
    end else begin
      unsupported++;
    end
  endfunction

  // ------------------------------------------------------------------
  // Job

  // Adds to `written` every output byte of the job with its value
  function void run(afl_job job, afl_image image, ref afl_byte_map_t written);
    int unsigned left;
    int unsigned top;
    int unsigned right;
    int unsigned bottom;
    int unsigned bytes_per_pixel = format_bytes(job.out_format);
    bit [15:0] background_alpha = afl_fp16::from_u016(job.background_a);
    afl_rgba_t background = '{
        job.background_r,
        job.background_g,
        job.background_b,
        background_alpha
    };
    afl_rgba_t pixel;
    afl_rgba_t source;
    bit [15:0] fill_field;
    bit fill;
    bit blocked;
    bit [7:0] bytes[8];
    bit [7:0] alpha_lanes;
    afl_addr_t address;
    int unsigned column;
    int unsigned row;
    bit yuv = afl_yuv_format::is_yuv(job.out_format);
    afl_yuv_codes_t grid[int];

    warn_unpack  = 3'b000;
    warn_blender = 3'b000;
    out_seed = job.out_seed;
    color.start_job(job);
    sampler.start(job);
    job.written_box(left, top, right, bottom);
    for (int y = top; y < bottom; y++) begin
      for (int x = left; x < right; x++) begin
        pixel = background;
        fill_field = background_alpha;

        // slots in order
        foreach (job.slots[s]) begin
          afl_slot_cfg slot = job.slots[s];
          if (!slot.enable) continue;
          if (!inside_rect(x, y, slot.dst_left, slot.dst_top, slot.dst_right, slot.dst_bottom))
            continue;
          blocked = 1'b0;
          for (int i = 0; i < CLEAR_RECTS; i++)
          if (slot.clear_mask[i] && inside_rect(
                  x, y, job.clear_left[i], job.clear_top[i], job.clear_right[i], job.clear_bottom[i]
              ))
            blocked = 1'b1;
          if (blocked) continue;
          sample (image, slot, x, y, source, fill);
          if (s == job.alpha_fill_slot) fill_field = fill_alpha(slot, source, fill);
          blend(slot, source, fill, pixel);
        end

        // alpha fill
        case (job.alpha_fill_mode)
          FILL_OPAQUE: pixel[3] = 16'h3C00;
          FILL_BACKGROUND: pixel[3] = background_alpha;
          FILL_SOURCE_ALPHA: pixel[3] = fill_field;
          default: ;
        endcase

        if (keep_composed) composed[y*65536+x] = pixel;
        afl_out_layout::to_memory(job, x, y, column, row);
        out_column = column;
        out_row = row;
        color.out_pixel(this, job, pixel, bytes, alpha_lanes);
        if (yuv) begin
          grid[row*65536+column] = yuv_codes;
          continue;
        end
        address = afl_out_layout::sample_address(job, 0, column, row);
        for (int i = 0; i < bytes_per_pixel; i++) begin
          if (job.alpha_fill_mode == FILL_DESTINATION && alpha_lanes[i]) continue;
          written[afl_addr_t'(address+i)] = bytes[i];
        end
      end
    end
    if (yuv) afl_out_layout::write_yuv(job, grid, written);
    if (unsupported != 0)
      afl_log::error("model", $sformatf(
                     "%s: %0d pixels in formats the model lacks", job.name, unsupported));
    unsupported = 0;
  endfunction

endclass
