// Unit test of afl_out_color with a TNR tap sink, the colour stages bypassed
// or, on some jobs, a flat OETF curve and OCSC1 as an offset
module tb_afl_out_color;
  import afl_pkg::*;
  import afl_out_pkg::afl_out_fmt_t;
  import afl_out_pkg::out_format;

  localparam int unsigned TimeoutCycles = 3_000_000;
  localparam int unsigned Jobs = 40;
  localparam int unsigned YuvJobs = 96;
  localparam int unsigned YuvRateJobs = 48;
  localparam int unsigned MaxWidth = 200;
  localparam int unsigned MaxHeight = 90;
  localparam logic [15:0] Fp16One = 16'h3C00;
  // Every OETF entry, so a lookup gives it, or its negative when mirrored
  localparam int unsigned OetfLevel = 40000;
  localparam int unsigned OetfIntervals = 512;

  logic clk;
  logic rst_n;

  afl_cfg_if cfg (.clk(clk));
  afl_stream_if #(.T(afl_drain_t)) drain (.clk(clk));
  afl_stream_if #(.T(afl_tnr_tap_t)) tap (.clk(clk));
  afl_wr_client_if out_wr (.clk(clk));
  afl_tbl_wr_if tbl (.clk(clk));
  afl_status_if status (.clk(clk));

  afl_out_color u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg.unit),
      .drain_in(drain.sink),
      .out_wr  (out_wr.client),
      .tnr_tap (tap.source),
      .tbl     (tbl.sink),
      .status  (status.out_color)
  );


  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Unused side of the interface
  assign out_wr.fence_done = 1'b0;

  // Flat OETF curve, 32 intervals in each segment, loaded once after reset
  task automatic load_oetf();
    for (int i = 0; i < 3 + OetfIntervals + 1; i++) begin
      @(negedge clk);
      tbl.valid = 1'b1;
      tbl.table_id = TABLE_OETF;
      tbl.slot = '0;
      tbl.header = i < 3;
      tbl.index = TABLE_INDEX_W'(i < 3 ? i : i - 3);
      tbl.data = '0;
      if (i < 3) begin
        for (int k = 0; k < 16; k++) tbl.data[3*k+:3] = 3'd5;
      end else begin
        tbl.data[47:0] = {3{16'(OetfLevel)}};
      end
    end
    @(negedge clk);
    tbl.valid = 1'b0;
    repeat (64) @(negedge clk);
  endtask

  // TNR tap sink, ready most of the time
  always @(negedge clk) begin
    tap.ready = $urandom_range(0, 3) != 0;
  end

  // -------------------------------------------------------------------------
  // Reference model
  // -------------------------------------------------------------------------
  // The output image is given in composition coordinates and lies transposed in memory
  function automatic int unsigned memory_last_x(input afl_out_cfg_t c);
    return c.ctrl.transpose ? c.img_height : c.img_width;
  endfunction

  function automatic int unsigned memory_last_y(input afl_out_cfg_t c);
    return c.ctrl.transpose ? c.img_width : c.img_height;
  endfunction

  function automatic int unsigned bytes_per_pixel(input afl_format_e format);
    return format == FMT_FP16_RGBA ? 8 : 4;
  endfunction

  // round(v (2^n - 1)) of an FP16 value clamped to [0, 1]
  // Stochastic rounding noise of memory coordinates (x, y) and component c
  function automatic int unsigned noise(input logic [15:0] seed, input int unsigned x,
                                        input int unsigned y, input int unsigned c);
    logic [31:0] h;
    h = {14'(x), 14'(y), 2'(c), 2'b00} ^ {seed, seed};
    for (int round = 0; round < 3; round++) begin
      h = h ^ (h << 13);
      h = h ^ (h >> 17);
      h = h ^ (h << 5);
      h = h + 32'h9E3779B9;
    end
    return h[31:16];
  endfunction

  function automatic int unsigned quantize(input logic [15:0] value, input int unsigned n,
                                           input int unsigned round_mode, input int unsigned r = 0);
    int unsigned exponent;
    longint unsigned mantissa;
    longint unsigned numerator;  // v = numerator / 2^24
    longint unsigned product;
    longint unsigned whole;
    longint unsigned rest;
    longint unsigned half;
    exponent = value[14:10];
    mantissa = value[9:0];
    if (exponent == 31 && mantissa != 0) begin
      return 0;
    end
    if (value[15]) begin
      return 0;
    end
    if (value[14:0] >= 15'h3C00) begin
      return (1 << n) - 1;
    end
    numerator = exponent == 0 ? mantissa : (mantissa + 1024) * (longint'(1) << (exponent - 1));
    product = numerator * ((longint'(1) << n) - 1);
    whole = product / (longint'(1) << 24);
    rest = product - whole * (longint'(1) << 24);
    half = longint'(1) << 23;
    case (round_mode)
      1: if (rest >= half) whole++;
      2: if (rest > half || (rest == half && whole % 2 == 1)) whole++;
      3: if (rest + (longint'(r) << 8) >= (longint'(1) << 24)) whole++;
      default: ;
    endcase
    return int'(whole);
  endfunction

  // q = c (2^n - 1) / 65535 of a U0.16 code, never a tie
  function automatic int unsigned quantize_code(input logic [15:0] code, input int unsigned n,
                                                input int unsigned round_mode,
                                                input int unsigned r = 0);
    longint unsigned product;
    longint unsigned whole;
    longint unsigned rest;
    product = longint'(code) * ((longint'(1) << n) - 1);
    whole = product / 65535;
    rest = product % 65535;
    case (round_mode)
      1, 2: if (2 * rest > 65535) whole++;
      3: if (rest * 65536 + longint'(r) * 65535 >= longint'(65535) * 65536) whole++;
      default: ;
    endcase
    return int'(whole);
  endfunction

  // A color component at the formatter of a fixed-point format. With
  // OutGInputU16 the FP16 bits are a code, clamped against the code limits.
  // With the OETF selected the code is the flat curve's level, 0 for a
  // mirrored negative input (saturated), plus the OCSC1 offset.
  function automatic int unsigned color_code(input afl_out_cfg_t c, input int unsigned channel,
                                             input logic [15:0] value, input int unsigned n,
                                             input int unsigned r);
    logic [15:0] low;
    logic [15:0] high;
    if (c.ctrl.oetf_en && c.hub.outg_src != OUTHUB_OCSC0) begin
      int code;
      code = value[15] && !(value[14:10] == 5'h1F && value[9:0] != 0) && c.oetf.mirror ?
          0 : OetfLevel;
      if (c.hub.outg_src == OUTHUB_OCSC1 && c.ctrl.ocsc1_en) begin
        code += int'(c.ocsc1[4*channel+3]);
      end
      value = code > 65535 ? 16'hFFFF : 16'(code);
    end else if (!c.ctrl.input_u16) begin
      return quantize(value, n, c.ctrl.round_mode, r);
    end
    low  = channel == 0 ? c.clamp.r_min : channel == 1 ? c.clamp.g_min : c.clamp.b_min;
    high = channel == 0 ? c.clamp.r_max : channel == 1 ? c.clamp.g_max : c.clamp.b_max;
    if (c.ctrl.clamp_en) begin
      value = value > high ? high : value;
      value = value < low ? low : value;
    end
    return quantize_code(value, n, c.ctrl.round_mode, r);
  endfunction

  function automatic logic [15:0] fp16_handle(input logic [15:0] value, input int unsigned mode);
    logic is_nan;
    logic is_inf;
    is_nan = value[14:10] == 5'h1F && value[9:0] != 0;
    is_inf = value[14:10] == 5'h1F && value[9:0] == 0;
    if (mode == 1 && (is_nan || is_inf)) return 16'h0000;
    if (mode == 2) begin
      if (is_nan) return 16'h0000;
      if (is_inf) return value[15] ? 16'hFBFF : 16'h7BFF;
    end
    return value;
  endfunction

  // FP16 RNE(k / 65536) for k up to 65536
  function automatic logic [15:0] fp16_of_factor(input int unsigned k);
    int unsigned top;
    longint unsigned scaled;
    longint unsigned mantissa;
    longint unsigned rest;
    int shift;
    if (k < 4) begin
      return 16'(k * 256);
    end
    top = 0;
    for (int i = 0; i < 18; i++) begin
      if (k >> i != 0) top = i;
    end
    shift = int'(top) - 10;
    if (shift <= 0) begin
      mantissa = longint'(k) << (-shift);
    end else begin
      scaled = longint'(k) >> shift;
      rest = longint'(k) - (scaled << shift);
      mantissa = scaled;
      if (rest > (longint'(1) << (shift - 1))
          || (rest == (longint'(1) << (shift - 1)) && scaled % 2 == 1)) begin
        mantissa++;
      end
    end
    if (mantissa == 2048) begin
      mantissa = 1024;
      top++;
    end
    return {1'b0, 5'(top - 16 + 15), 10'(mantissa - 1024)};
  endfunction

  // Expected bytes of the job, by address, and the bytes seen
  logic [7:0] expected_bytes[longint unsigned];
  int unsigned written[longint unsigned];
  int errors;

  // Quantized Y, U and V of a YUV job by memory position (row x 65536 + column)
  int unsigned yuv_code[longint unsigned][3];

  function automatic int unsigned depth_bits(input afl_out_fmt_t f);
    case (f.depth)
      afl_out_pkg::DEPTH_10: return 10;
      afl_out_pkg::DEPTH_12: return 12;
      afl_out_pkg::DEPTH_16: return 16;
      default: return 8;
    endcase
  endfunction

  // 16-bit sample word of a code
  function automatic logic [15:0] sample_word(input afl_out_fmt_t f, input int unsigned value);
    int unsigned n;
    n = depth_bits(f);
    return f.msb_aligned ? 16'(value << (16 - n)) : 16'(value);
  endfunction

  task automatic expect_sample(input afl_out_cfg_t c, input int unsigned plane,
                               input int unsigned column, input int unsigned row,
                               input int unsigned bytes, input logic [31:0] value);
    longint unsigned addr;
    if (c.ctrl.wr_disable) begin
      return;
    end
    addr = longint'(c.plane_addr[plane]) + longint'(row) * longint'(c.plane_pitch[plane]) +
        longint'(column * bytes);
    for (int i = 0; i < bytes; i++) begin
      expected_bytes[addr+i] = value[8*i+:8];
    end
  endtask

  // Luma sample now, chroma once the job's pixels are known
  task automatic record_yuv(input afl_out_cfg_t c, input int unsigned x, input int unsigned y,
                            input afl_drain_pixel_t p);
    afl_out_fmt_t f;
    int unsigned ox;
    int unsigned oy;
    int unsigned n;
    int unsigned rm;
    longint unsigned key;
    f  = out_format(c.fmt.pixel_format);
    n  = depth_bits(f);
    rm = c.ctrl.round_mode;
    ox = c.ctrl.transpose ? y : x;
    oy = c.ctrl.transpose ? x : y;
    if (c.ctrl.flip_x) ox = memory_last_x(c) - ox;
    if (c.ctrl.flip_y) oy = memory_last_y(c) - oy;
    key = longint'(oy) * 65536 + longint'(ox);
    yuv_code[key][0] = color_code(c, 1, p.color[1], n, noise(c.random_seed, ox, oy, 1));
    yuv_code[key][1] = color_code(c, 2, p.color[2], n, noise(c.random_seed, ox, oy, 2));
    yuv_code[key][2] = color_code(c, 0, p.color[0], n, noise(c.random_seed, ox, oy, 0));
    expect_sample(c, 0, ox, oy, n > 8 ? 2 : 1, 32'(sample_word(f, yuv_code[key][0])));
  endtask

  // Chroma samples from the codes of their luma pairs
  task automatic expect_chroma(input afl_out_cfg_t c);
    afl_out_fmt_t f;
    int unsigned  n;
    int unsigned  sub_x;
    int unsigned  sub_y;
    f = out_format(c.fmt.pixel_format);
    n = depth_bits(f);
    sub_x = f.sub_x;
    sub_y = f.sub_y;
    foreach (yuv_code[key]) begin
      int unsigned ox;
      int unsigned oy;
      int unsigned result[2];
      ox = int'(key % 65536);
      oy = int'(key / 65536);
      if ((sub_x && ox % 2 != 0) || (sub_y && oy % 2 != 0)) continue;
      for (int comp = 0; comp < 2; comp++) begin
        int unsigned rows  [2];
        int unsigned value;
        for (int j = 0; j <= int'(sub_y); j++) begin
          int unsigned a;
          int unsigned b;
          longint unsigned first;
          first = longint'(oy + j) * 65536 + ox;
          if (!yuv_code.exists(first) || (sub_x && !yuv_code.exists(first + 1))) begin
            errors++;
            $error("pair of (%0d, %0d) not written", ox, oy + j);
            continue;
          end
          a = yuv_code[first][comp+1];
          b = sub_x ? yuv_code[first+1][comp+1] : a;
          case (c.fmt.chroma_loc_h)
            0: rows[j] = a;
            1: rows[j] = a + b;
            default: rows[j] = b;
          endcase
          if (!sub_x) rows[j] = a;
        end
        if (!sub_y) begin
          value = rows[0];
          if (sub_x && c.fmt.chroma_loc_h == 1) value = (value + 1) / 2;
        end else begin
          case (c.fmt.chroma_loc_v)
            0: value = rows[0];
            1: value = rows[0] + rows[1];
            default: value = rows[1];
          endcase
          if (c.fmt.chroma_loc_h == 1 && c.fmt.chroma_loc_v == 1) value = (value + 2) / 4;
          else if (c.fmt.chroma_loc_h == 1 || c.fmt.chroma_loc_v == 1) value = (value + 1) / 2;
        end
        result[comp] = value;
      end
      if (f.planar) begin
        expect_sample(c, 1, ox >> sub_x, oy >> sub_y, n > 8 ? 2 : 1, 32'(sample_word(f, result[0]
                      )));
        expect_sample(c, 2, ox >> sub_x, oy >> sub_y, n > 8 ? 2 : 1, 32'(sample_word(f, result[1]
                      )));
      end else if (n == 8) begin
        expect_sample(c, 1, ox >> sub_x, oy >> sub_y, 2, {16'd0, 8'(result[1]), 8'(result[0])});
      end else begin
        expect_sample(c, 1, ox >> sub_x, oy >> sub_y, 4, {
                      sample_word(f, result[1]), sample_word(f, result[0])});
      end
    end
  endtask

  task automatic expect_pixel(input afl_out_cfg_t c, input int unsigned x, input int unsigned y,
                              input afl_drain_pixel_t p);
    int unsigned ox;
    int unsigned oy;
    longint unsigned addr;
    logic [15:0] alpha;
    logic [63:0] bytes;
    logic [7:0] keep;
    int unsigned bpp;
    int unsigned r;
    int unsigned g;
    int unsigned b;
    int unsigned a;
    int unsigned rm;

    if (out_format(c.fmt.pixel_format).yuv) begin
      record_yuv(c, x, y, p);
      return;
    end
    ox = c.ctrl.transpose ? y : x;
    oy = c.ctrl.transpose ? x : y;
    if (c.ctrl.flip_x) ox = memory_last_x(c) - ox;
    if (c.ctrl.flip_y) oy = memory_last_y(c) - oy;
    bpp = bytes_per_pixel(c.fmt.pixel_format);
    addr = longint'(c.plane_addr[0]) + longint'(oy) * longint'(c.plane_pitch[0]) + longint'(ox * bpp);

    // The drained alpha already follows the fill mode; DESTINATION only turns its strobes off
    alpha = p.color[3];

    rm = c.ctrl.round_mode;
    keep = '1;
    bytes = '0;
    if (c.fmt.pixel_format == FMT_A2R10G10B10) begin
      r = color_code(c, 0, p.color[0], 10, noise(c.random_seed, ox, oy, 0));
      g = color_code(c, 1, p.color[1], 10, noise(c.random_seed, ox, oy, 1));
      b = color_code(c, 2, p.color[2], 10, noise(c.random_seed, ox, oy, 2));
      a = quantize(alpha, 2, rm, noise(c.random_seed, ox, oy, 3));
      bytes[31:0] = (a << 30) | (r << 20) | (g << 10) | b;
    end else if (c.fmt.pixel_format == FMT_FP16_RGBA) begin
      bytes = {
        fp16_handle(alpha, c.ctrl.fp16_mode),
        fp16_handle(p.color[2], c.ctrl.fp16_mode),
        fp16_handle(p.color[1], c.ctrl.fp16_mode),
        fp16_handle(p.color[0], c.ctrl.fp16_mode)
      };
      keep = c.alpha.fill_mode == ALPHA_FILL_DESTINATION ? 8'h3F : 8'hFF;
    end else begin
      r = color_code(c, 0, p.color[0], 8, noise(c.random_seed, ox, oy, 0));
      g = color_code(c, 1, p.color[1], 8, noise(c.random_seed, ox, oy, 1));
      b = color_code(c, 2, p.color[2], 8, noise(c.random_seed, ox, oy, 2));
      a = quantize(alpha, 8, rm, noise(c.random_seed, ox, oy, 3));
      case (c.fmt.pixel_format)
        FMT_A8R8G8B8: bytes[31:0] = {8'(a), 8'(r), 8'(g), 8'(b)};
        FMT_A8B8G8R8: bytes[31:0] = {8'(a), 8'(b), 8'(g), 8'(r)};
        FMT_B8G8R8A8: bytes[31:0] = {8'(b), 8'(g), 8'(r), 8'(a)};
        default: bytes[31:0] = {8'(r), 8'(g), 8'(b), 8'(a)};
      endcase
      if (c.alpha.fill_mode == ALPHA_FILL_DESTINATION) begin
        keep = c.fmt.pixel_format inside {FMT_A8R8G8B8, FMT_A8B8G8R8} ? 8'h07 : 8'h0E;
      end
    end
    if (c.ctrl.wr_disable) begin
      return;
    end
    for (int i = 0; i < bpp; i++) begin
      if (keep[i]) begin
        expected_bytes[addr+i] = bytes[8*i+:8];
      end
    end
  endtask

  // -------------------------------------------------------------------------
  // Stimulus
  // -------------------------------------------------------------------------
  function automatic logic [15:0] random_fp16();
    int unsigned pick;
    pick = $urandom_range(0, 99);
    if (pick < 8) return 16'h3800;  // 0.5, a tie at every depth
    if (pick < 14) return $urandom_range(0, 1) ? 16'h37FF : 16'h3801;
    if (pick < 17) return 16'h7C00 | 16'($urandom_range(0, 1) << 15);
    if (pick < 20) return 16'h7C01 + 16'($urandom_range(0, 1022)) | 16'($urandom_range(0, 1) << 15);
    if (pick < 26) return 16'h8000 | 16'($urandom());
    if (pick < 32) return 16'h3C00 + 16'($urandom_range(0, 16'h3FFF));
    if (pick < 36) return 16'($urandom_range(0, 1023));
    if (pick < 40) return $urandom_range(0, 1) ? 16'h3C00 : 16'h0000;
    return 16'($urandom_range(0, 16'h3BFF));
  endfunction

  afl_drain_t drain_q[$];
  int unsigned tiles_expected;
  int unsigned tiles_drained;
  int unsigned quads_in_job;

  task automatic build_job(input afl_out_cfg_t c);
    int unsigned width;
    int unsigned height;
    int unsigned tiles_x;
    int unsigned tiles_y;
    width   = c.target.right - c.target.left;
    height  = c.target.bottom - c.target.top;
    tiles_x = (width + TILE_W - 1) / TILE_W;
    tiles_y = (height + TILE_H - 1) / TILE_H;
    drain_q.delete();
    yuv_code.delete();
    tiles_expected = tiles_x * tiles_y;
    for (int ty = 0; ty < tiles_y; ty++) begin
      for (int tx = 0; tx < tiles_x; tx++) begin
        int unsigned tile_x;
        int unsigned tile_y;
        int unsigned x0;
        int unsigned x1;
        int unsigned y0;
        int unsigned y1;
        int unsigned first;
        int unsigned start_index;
        tile_x = c.target.left + tx * TILE_W;
        tile_y = c.target.top + ty * TILE_H;
        x0 = tile_x;
        y0 = tile_y;
        x1 = tile_x + TILE_W < c.target.right ? tile_x + TILE_W : c.target.right;
        y1 = tile_y + TILE_H < c.target.bottom ? tile_y + TILE_H : c.target.bottom;
        start_index = drain_q.size();
        if (!c.ctrl.transpose) begin
          for (int y = y0; y < y1; y++) begin
            for (int x = x0; x < x1; x += PPC) begin
              afl_drain_t d;
              d = '0;
              d.pos.x = COORD_W'(x);
              d.pos.y = COORD_W'(y);
              for (int k = 0; k < PPC; k++) begin
                d.pos.lanes[k] = x + k < x1;
                for (int ch = 0; ch < 4; ch++) d.pixel[k].color[ch] = random_fp16();
                d.pixel[k].fill_alpha = random_fp16();
                if (d.pos.lanes[k]) expect_pixel(c, x + k, y, d.pixel[k]);
              end
              drain_q.push_back(d);
            end
          end
        end else begin
          for (int x = x0; x < x1; x++) begin
            for (int y = y0; y < y1; y += PPC) begin
              afl_drain_t d;
              d = '0;
              d.pos.x = COORD_W'(x);
              d.pos.y = COORD_W'(y);
              d.pos.column = 1'b1;
              for (int k = 0; k < PPC; k++) begin
                d.pos.lanes[k] = y + k < y1;
                for (int ch = 0; ch < 4; ch++) d.pixel[k].color[ch] = random_fp16();
                d.pixel[k].fill_alpha = random_fp16();
                if (d.pos.lanes[k]) expect_pixel(c, x, y + k, d.pixel[k]);
              end
              drain_q.push_back(d);
            end
          end
        end
        first = start_index;
        drain_q[drain_q.size()-1].pos.tile_end = 1'b1;
      end
    end
    drain_q[drain_q.size()-1].pos.job_last = 1'b1;
    quads_in_job = drain_q.size();
    if (out_format(c.fmt.pixel_format).yuv) begin
      expect_chroma(c);
    end
  endtask

  function automatic afl_out_cfg_t random_cfg(input int job);
    afl_out_cfg_t c;
    afl_format_e formats[6];
    afl_alpha_fill_e fills[5];
    int unsigned width;
    int unsigned height;
    int unsigned bpp;
    formats = '{
        FMT_A8R8G8B8,
        FMT_A8B8G8R8,
        FMT_B8G8R8A8,
        FMT_R8G8B8A8,
        FMT_A2R10G10B10,
        FMT_FP16_RGBA
    };
    fills = '{
        ALPHA_FILL_OPAQUE,
        ALPHA_FILL_BACKGROUND,
        ALPHA_FILL_DESTINATION,
        ALPHA_FILL_COMPOSITED,
        ALPHA_FILL_SOURCE_ALPHA
    };
    c = '0;
    c.fmt.pixel_format = formats[job%6];
    c.alpha.fill_mode = fills[(job/6)%5];
    if (c.fmt.pixel_format == FMT_A2R10G10B10 && c.alpha.fill_mode == ALPHA_FILL_DESTINATION) begin
      c.alpha.fill_mode = ALPHA_FILL_COMPOSITED;
    end
    c.ctrl.round_mode = afl_round_e'($urandom_range(0, 3));
    c.random_seed = 16'($urandom());
    c.ctrl.fp16_mode = afl_fp16_mode_e'($urandom_range(0, 2));
    c.ctrl.transpose = $urandom_range(0, 1);
    c.ctrl.flip_x = $urandom_range(0, 1);
    c.ctrl.flip_y = $urandom_range(0, 1);
    c.ctrl.wr_disable = $urandom_range(0, 15) == 0;
    c.background.a = 16'($urandom());
    width = $urandom_range(8, MaxWidth);
    height = $urandom_range(4, MaxHeight);
    c.img_width = 16'(width - 1);
    c.img_height = 16'(height - 1);
    // Target in composition coordinates
    c.target.left = 16'($urandom_range(0, width - 1));
    c.target.right = 16'($urandom_range(c.target.left + 1, width));
    c.target.top = 16'($urandom_range(0, height - 1));
    c.target.bottom = 16'($urandom_range(c.target.top + 1, height));
    bpp = bytes_per_pixel(c.fmt.pixel_format);
    c.plane_addr[0] = 64'(32 * $urandom_range(1, 4096)) + 64'h1_0000_0000;
    c.plane_pitch[0] = 32 * (((memory_last_x(c) + 1) * bpp + 31) / 32 + $urandom_range(0, 3));
    draw_input_u16(c);
    return c;
  endfunction

  // OutGInputU16 on a third of the jobs, with the code clamp on half of those.
  // The FP16 RGBA format ignores both bits here, as the clamp is not modelled
  // for FP16 values.
  function automatic void draw_input_u16(inout afl_out_cfg_t c);
    if (c.fmt.pixel_format != FMT_FP16_RGBA && $urandom_range(0, 3) == 0) begin
      c.ctrl.oetf_en  = 1'b1;
      c.oetf.mirror   = $urandom_range(0, 1);
      c.oetf.interp   = $urandom_range(0, 1);
      c.oetf_fp_norm  = $urandom();
      c.hub.outg_src  = $urandom_range(0, 1) ? OUTHUB_OETF : OUTHUB_OCSC1;
      c.ctrl.ocsc1_en = $urandom_range(0, 3) != 0;
      for (int row = 0; row < 3; row++) begin
        c.ocsc1[4*row+row] = 32'd65536;
        c.ocsc1[4*row+3]   = $urandom_range(0, 1) ? 32'd20000 : 32'd0;
      end
    end
    c.ctrl.input_u16 = $urandom_range(0, 2) == 0;
    c.ctrl.clamp_en = c.ctrl.input_u16 && c.fmt.pixel_format != FMT_FP16_RGBA &&
        $urandom_range(0, 1);
    c.clamp.r_min = 16'($urandom_range(0, 20000));
    c.clamp.g_min = 16'($urandom_range(0, 20000));
    c.clamp.b_min = 16'($urandom_range(0, 40000));
    c.clamp.r_max = 16'($urandom_range(30000, 65535));
    c.clamp.g_max = 16'($urandom_range(30000, 65535));
    c.clamp.b_max = 16'($urandom_range(20000, 65535));
  endfunction

  // Edges of one axis with the parity that a subsampled memory axis needs
  function automatic void even_edges(inout logic [15:0] low, inout logic [15:0] high,
                                     input int unsigned size, input int unsigned parity);
    if (low % 2 != parity) low = low + 1;
    if (high % 2 != parity) high = high - 1;
    if (high <= low || high > size) begin
      low  = 16'(parity);
      high = 16'(parity + 2);
    end
  endfunction

  function automatic afl_out_cfg_t random_yuv_cfg(input int job);
    afl_out_cfg_t c;
    afl_out_fmt_t f;
    afl_format_e  formats  [24];
    int unsigned  width;
    int unsigned  height;
    int unsigned  x_parity;
    int unsigned  y_parity;
    formats = '{
        FMT_Y8_UV8_444,
        FMT_Y8_UV8_422,
        FMT_Y8_UV8_420,
        FMT_Y8_U8_V8_444,
        FMT_Y8_U8_V8_422,
        FMT_Y8_U8_V8_420,
        FMT_Y10_UV10_444,
        FMT_Y10_UV10_422,
        FMT_Y10_UV10_420,
        FMT_Y10_U10_V10_444,
        FMT_Y10_U10_V10_422,
        FMT_Y10_U10_V10_420,
        FMT_Y12_UV12_444,
        FMT_Y12_UV12_422,
        FMT_Y12_UV12_420,
        FMT_Y12_U12_V12_444,
        FMT_Y12_U12_V12_422,
        FMT_Y12_U12_V12_420,
        FMT_Y16_VU16_444,
        FMT_Y16_VU16_422,
        FMT_Y16_VU16_420,
        FMT_Y16_U16_V16_444,
        FMT_Y16_U16_V16_422,
        FMT_Y16_U16_V16_420
    };
    c = '0;
    c.fmt.pixel_format = formats[job%24];
    c.fmt.chroma_loc_h = 2'($urandom_range(0, 2));
    c.fmt.chroma_loc_v = 2'($urandom_range(0, 2));
    f = out_format(c.fmt.pixel_format);
    c.alpha.fill_mode = ALPHA_FILL_OPAQUE;
    c.ctrl.round_mode = afl_round_e'($urandom_range(0, 3));
    c.random_seed = 16'($urandom());
    c.ctrl.transpose = $urandom_range(0, 1);
    c.ctrl.flip_x = $urandom_range(0, 1);
    c.ctrl.flip_y = $urandom_range(0, 1);
    c.ctrl.wr_disable = $urandom_range(0, 23) == 0;
    width = $urandom_range(4, MaxWidth);
    height = $urandom_range(4, MaxHeight);
    c.img_width = 16'(width - 1);
    c.img_height = 16'(height - 1);
    c.target.left = 16'($urandom_range(0, width - 1));
    c.target.right = 16'($urandom_range(c.target.left + 1, width));
    c.target.top = 16'($urandom_range(0, height - 1));
    c.target.bottom = 16'($urandom_range(c.target.top + 1, height));
    if ($urandom_range(0, 3) == 0) begin
      c.target = '{left: 16'd0, right: 16'(width), top: 16'd0, bottom: 16'(height)};
    end

    // Even corners in memory coordinates
    x_parity = c.ctrl.flip_x ? (memory_last_x(c) + 1) % 2 : 0;
    y_parity = c.ctrl.flip_y ? (memory_last_y(c) + 1) % 2 : 0;
    if (f.sub_x) begin
      if (c.ctrl.transpose) even_edges(c.target.top, c.target.bottom, height, x_parity);
      else even_edges(c.target.left, c.target.right, width, x_parity);
    end
    if (f.sub_y) begin
      if (c.ctrl.transpose) even_edges(c.target.left, c.target.right, width, y_parity);
      else even_edges(c.target.top, c.target.bottom, height, y_parity);
    end

    // Planes apart, pitches of a row and up to three more words
    for (int p = 0; p < 3; p++) begin
      int unsigned columns;
      int unsigned bytes_log2;
      columns = p > 0 && f.sub_x ? (memory_last_x(c) + 2) / 2 : memory_last_x(c) + 1;
      bytes_log2 = p == 0 ? f.luma_bytes_log2 : f.chroma_bytes_log2;
      c.plane_addr[p] = 64'h1_0000_0000 + 64'(p) * 64'h1000_0000 +
          64'(32 * $urandom_range(0, 4096));
      c.plane_pitch[p] = 32 * (((columns << bytes_log2) + 31) / 32 + $urandom_range(0, 3));
    end
    draw_input_u16(c);
    return c;
  endfunction

  // Drain driver
  int drain_rate;

  always @(posedge clk) begin
    if (!rst_n) begin
      drain.valid <= 1'b0;
    end else begin
      if (drain.valid && drain.ready) begin
        void'(drain_q.pop_front());
      end
      if (drain.valid && !drain.ready) begin
        // hold
      end else if (drain_q.size() > (drain.valid && drain.ready ? 0 : 0) && $urandom_range(
              0, 99
          ) < drain_rate) begin
        drain.valid <= 1'b1;
      end else begin
        drain.valid <= 1'b0;
      end
    end
  end

  assign drain.data = drain_q.size() != 0 ? drain_q[0] : '0;

  // Write client
  int ready_rate;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_wr.seg_ready <= 1'b0;
    end else begin
      out_wr.seg_ready <= $urandom_range(0, 99) < ready_rate;
    end
  end

  always @(posedge clk) begin
    if (rst_n && out_wr.seg_valid && out_wr.seg_ready) begin
      for (int b = 0; b < WORD_BYTES; b++) begin
        if (out_wr.seg.strb[b]) begin
          longint unsigned addr;
          addr = longint'(out_wr.seg.addr) + b;
          if (!expected_bytes.exists(addr)) begin
            errors++;
            if (errors < 20) $error("byte %h written outside the expected pixels", addr);
          end else begin
            if (written.exists(addr)) begin
              errors++;
              if (errors < 20) $error("byte %h written twice", addr);
            end
            written[addr] = 1;
            if (out_wr.seg.data[8*b+:8] !== expected_bytes[addr]) begin
              errors++;
              if (errors < 20)
                $error(
                    "byte %h is %h, expected %h",
                    addr,
                    out_wr.seg.data[8*b+:8],
                    expected_bytes[addr]
                );
            end
          end
        end
      end
    end
    if (rst_n && status.tile_drained) begin
      tiles_drained++;
    end
    if (rst_n && !cfg.cfg.tnr.ctrl.enable && tap.valid) begin
      errors++;
      $error("TNR tap moved while TNR is disabled");
    end
  end

  // Watchdog
  initial begin
    repeat (TimeoutCycles) @(posedge clk);
    $fatal(1, "tb_afl_out_color: watchdog expired");
  end

  initial begin
    automatic afl_out_cfg_t c;
    automatic int unsigned start_cycle;
    automatic int unsigned cycles;
    automatic longint unsigned missing;
    automatic logic full_rate;

    errors = 0;
    tiles_drained = 0;
    drain_rate = 100;
    ready_rate = 100;
    cfg.cfg = '0;
    cfg.job_start = 1'b0;
    cfg.job_active = 1'b0;
    cfg.stop = 1'b0;
    cfg.surface_id = '0;
    tbl.valid = 1'b0;
    rst_n = 1'b0;
    repeat (8) @(posedge clk);
    rst_n = 1'b1;
    load_oetf();

    for (int job = 0; job < Jobs + YuvJobs; job++) begin
      c = job < Jobs ? random_cfg(job) : random_yuv_cfg(job - Jobs);
      // Full-rate job for the throughput check
      full_rate = job == 0 || (job >= Jobs && job < Jobs + YuvRateJobs);
      if (job == 0) begin
        c.fmt.pixel_format = FMT_A8R8G8B8;
        c.ctrl.transpose = 1'b0;
        c.ctrl.flip_x = 1'b1;
        c.ctrl.wr_disable = 1'b0;
        c.img_width = 16'd191;
        c.img_height = 16'd63;
        c.target = '{left: 16'd3, right: 16'd189, top: 16'd0, bottom: 16'd64};
        c.plane_pitch[0] = 32 * 24;
      end
      // Every YUV format at full rate along rows and down columns
      if (job >= Jobs && job < Jobs + YuvRateJobs) begin
        c.ctrl.transpose = (job - Jobs) / 24;
        c.ctrl.flip_x = 1'b1;
        c.ctrl.flip_y = (job - Jobs) / 2 % 2;
        c.ctrl.wr_disable = 1'b0;
        c.img_width = 16'd191;
        c.img_height = 16'd63;
        c.target = '{left: 16'd2, right: 16'd190, top: 16'd2, bottom: 16'd62};
        for (int p = 0; p < 3; p++) c.plane_pitch[p] = 32 * 24;
      end
      expected_bytes.delete();
      written.delete();
      @(negedge clk);
      cfg.cfg.out = c;
      cfg.cfg.tnr.ctrl.enable = !full_rate && job % 7 == 3;
      repeat (4) @(negedge clk);
      build_job(c);
      tiles_drained = 0;
      drain_rate = full_rate ? 100 : $urandom_range(30, 100);
      ready_rate = full_rate ? 100 : $urandom_range(20, 100);
      start_cycle = $time / 10;
      while (tiles_drained < tiles_expected) @(posedge clk);
      cycles = $time / 10 - start_cycle;
      repeat (10) @(posedge clk);
      if (tiles_drained != tiles_expected) begin
        errors++;
        $error("job %0d: %0d tiles drained, %0d expected", job, tiles_drained, tiles_expected);
      end
      missing = 0;
      foreach (expected_bytes[addr]) begin
        if (!written.exists(addr)) missing++;
      end
      if (missing != 0) begin
        errors++;
        $error("job %0d: %0d bytes not written", job, missing);
      end
      if (full_rate && cycles > quads_in_job + quads_in_job / 16 + afl_out_pkg::PIPE_LATENCY + 22) begin
        errors++;
        $error("job %0d: %0d quads took %0d cycles", job, quads_in_job, cycles);
      end
      $display(
          "job %0d: format %0d fill %0d round %0d transpose %0d flip %0d%0d u16 %0d clamp %0d oetf %0d mirror %0d source %0d, %0d quads in %0d cycles",
          job, c.fmt.pixel_format, c.alpha.fill_mode, c.ctrl.round_mode, c.ctrl.transpose,
          c.ctrl.flip_x, c.ctrl.flip_y, c.ctrl.input_u16, c.ctrl.clamp_en, c.ctrl.oetf_en,
          c.oetf.mirror, c.hub.outg_src, quads_in_job, cycles);
    end
    if (errors != 0) begin
      $fatal(1, "tb_afl_out_color: %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
