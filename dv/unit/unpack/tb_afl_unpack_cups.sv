// Unit test of the planes stage and the unpack and chroma upsampler, with a
// behavioural surface cache between them. Luma footprint requests of random
// YUV slots walk their source like the geometry engine does, and every output
// component is checked against a model of the interface specification. Strip
// passes send segment records in bands of one to five rows. FP16 segments
// carry every pixel's specials on to the resampler and raise no warning here.
module tb_afl_unpack_cups;
  import afl_pkg::*;
  import afl_src_pkg::*;
  import afl_cache_pkg::*;

  localparam int unsigned TimeoutCycles = 3_000_000;
  localparam int unsigned CacheLatency = 6;
  localparam int unsigned MaxW = 96;
  localparam int unsigned MaxH = 48;

  logic clk;
  logic rst_n;

  afl_cfg_if cfg (.clk(clk));
  afl_status_if status (.clk(clk));
  afl_stream_if #(.T(afl_fp_req_t)) luma_s (.clk(clk));
  afl_stream_if #(.T(afl_fp_req_t)) req_s (.clk(clk));
  afl_stream_if #(.T(afl_fp_data_t)) data_s (.clk(clk));
  afl_stream_if #(.T(afl_fp_comp_t)) comp_s (.clk(clk));

  afl_geom_planes u_planes (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg),
      .req_in (luma_s),
      .req_out(req_s)
  );

  afl_unpack_cups u_unpack (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .fp_in     (data_s),
      .comp_out  (comp_s),
      .status    (status),
      .strip_warn('0)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  const
  afl_format_e
  Formats[24] = '{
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

  const
  int
  DefaultWeights[4][5] = '{
      '{0, 0, 256, 0, 0},
      '{0, -16, 216, 64, -8},
      '{-16, 144, 144, -16, 0},
      '{-8, 64, 216, -16, 0}
  };

  // Slot surfaces: plane bytes, row pitch, samples per row and rows
  byte unsigned mem[NUM_SLOTS][PLANES][];
  int pitch[NUM_SLOTS][PLANES];
  int plane_w[NUM_SLOTS][PLANES];
  int plane_h[NUM_SLOTS][PLANES];
  bit slot_on[NUM_SLOTS];

  afl_fp_comp_t expected[$];
  int errors;
  int checked;
  int windows;
  int segments;
  int short_bands;
  int outside_segments;
  int specials;
  int cycle;
  int in_rate;
  int out_rate;
  int cache_rate;

  // -------------------------------------------------------------------------
  // Format facts, from the pixel format table
  // -------------------------------------------------------------------------
  function automatic bit is_planar_format(afl_format_e f);
    return is_planar(f);
  endfunction

  function automatic int depth_of(afl_format_e f);
    case (f)
      FMT_Y8_UV8_444, FMT_Y8_UV8_422, FMT_Y8_UV8_420, FMT_Y8_U8_V8_444, FMT_Y8_U8_V8_422,
          FMT_Y8_U8_V8_420:
      return 8;
      FMT_Y10_UV10_444, FMT_Y10_UV10_422, FMT_Y10_UV10_420, FMT_Y10_U10_V10_444,
          FMT_Y10_U10_V10_422, FMT_Y10_U10_V10_420:
      return 10;
      FMT_Y12_UV12_444, FMT_Y12_UV12_422, FMT_Y12_UV12_420, FMT_Y12_U12_V12_444,
          FMT_Y12_U12_V12_422, FMT_Y12_U12_V12_420:
      return 12;
      default: return 16;
    endcase
  endfunction

  function automatic int sub_x_of(afl_format_e f);
    return (int'(f) inside {63, 70, 77, 84, 94, 101, 117, 128, 67, 72, 81, 86, 98, 103, 118, 125})
        ? 1 : 0;
  endfunction

  function automatic int sub_y_of(afl_format_e f);
    return (int'(f) inside {67, 72, 81, 86, 98, 103, 118, 125}) ? 1 : 0;
  endfunction

  // Bytes per sample (plane 0 or planar chroma) or per pair (semi-planar chroma)
  function automatic int sample_bytes(afl_format_e f, int plane);
    int b = depth_of(f) == 8 ? 1 : 2;
    if (f == FMT_FP16_RGBA) return 8;
    return (plane != 0 && !is_planar_format(f)) ? 2 * b : b;
  endfunction

  // Raw value of component `part` (0, or 1 for V of a pair) of a sample
  function automatic int raw_value(int slot, int plane, int x, int y, int part);
    afl_format_e f = cfg.cfg.slot[slot].fmt.pixel_format;
    int b = sample_bytes(f, plane);
    int addr = y * pitch[slot][plane] + x * b;
    int depth = depth_of(f);
    int word;
    if (depth == 8) return mem[slot][plane][addr+part];
    word = int'(mem[slot][plane][addr+2*part]) | (int'(mem[slot][plane][addr+2*part+1]) << 8);
    if (depth == 16) return word;
    // Semi-planar samples are MSB-aligned, planar ones LSB-aligned
    if (!is_planar_format(f)) return word >> (16 - depth);
    return word & ((1 << depth) - 1);
  endfunction

  function automatic int widen_value(int v, int depth, bit replicate);
    if (!replicate) return (v << (16 - depth)) & 16'hFFFF;
    case (depth)
      8: return v * 257;
      10: return (v << 6) | (v >> 4);
      12: return (v << 4) | (v >> 8);
      default: return v;
    endcase
  endfunction

  // -------------------------------------------------------------------------
  // Upsampling model
  // -------------------------------------------------------------------------
  function automatic int chroma_sample(int slot, int comp, int t, int u, int box[4]);
    afl_format_e f = cfg.cfg.slot[slot].fmt.pixel_format;
    bit replicate = cfg.cfg.slot[slot].ctrl.bit_pad_mode == BIT_PAD_MSB;
    if (t < box[0]) t = box[0];
    if (t > box[1]) t = box[1];
    if (u < box[2]) u = box[2];
    if (u > box[3]) u = box[3];
    if (is_planar_format(f))
      return widen_value(raw_value(slot, 1 + comp, t, u, 0), depth_of(f), replicate);
    return widen_value(raw_value(slot, 1, t, u, comp), depth_of(f), replicate);
  endfunction

  function automatic void axis(int slot, int pos, bit vertical, output int first, output int w[5]);
    afl_slot_cfg_t s = cfg.cfg.slot[slot];
    int siting = vertical ? int'(s.fmt.chroma_loc_v) : int'(s.fmt.chroma_loc_h);
    afl_filter_len_e length = vertical ? s.sclr.chroma_length_y : s.sclr.chroma_length_x;
    int q = 2 * pos - siting;
    int p = q & 3;
    for (int k = 0; k < 5; k++) w[k] = 0;
    if (length == FILTER_5TAP) begin
      first = ((q + 2) >>> 2) - 2;
      for (int k = 0; k < 5; k++) begin
        if (s.ctrl.cups_coeff_override) begin
          w[k] = int'($signed(s.cups_coeff[5*p+k][9:0]));
        end else begin
          w[k] = DefaultWeights[p][k];
        end
      end
    end else begin
      first = q >>> 2;
      w[0]  = 256 - 64 * p;
      w[1]  = 64 * p;
    end
  endfunction

  function automatic int upsample(int slot, int comp, int x, int y);
    afl_slot_cfg_t s = cfg.cfg.slot[slot];
    afl_format_e f = s.fmt.pixel_format;
    int sx = sub_x_of(f);
    int sy = sub_y_of(f);
    int left = int'(s.src_rect.left >> 16);
    int right = int'((s.src_rect.right + 32'hFFFF) >> 16) - 1;
    int top = int'(s.src_rect.top >> 16);
    int bottom = int'((s.src_rect.bottom + 32'hFFFF) >> 16) - 1;
    int box[4] = '{left >> sx, right >> sx, top >> sy, bottom >> sy};
    int vfirst;
    int vw[5];
    int hfirst;
    int hw[5];
    int vtaps;
    int htaps;
    longint total;
    int value;
    int vert[5];
    if (sy != 0) begin
      axis(slot, y, 1'b1, vfirst, vw);
      vtaps = s.sclr.chroma_length_y == FILTER_5TAP ? 5 : 2;
    end
    if (sx != 0) begin
      axis(slot, x, 1'b0, hfirst, hw);
      htaps = s.sclr.chroma_length_x == FILTER_5TAP ? 5 : 2;
    end else begin
      hfirst = x;
      htaps  = 1;
      hw[0]  = 256;
    end
    for (int h = 0; h < htaps; h++) begin
      int t = hfirst + h;
      if (sy != 0) begin
        total = 128;
        for (int k = 0; k < vtaps; k++)
        total += longint'(vw[k]) * chroma_sample(slot, comp, t, vfirst + k, box);
        total = total >>> 8;
        if (total > 524287) total = 524287;
        if (total < -524288) total = -524288;
        vert[h] = int'(total);
      end else begin
        vert[h] = chroma_sample(slot, comp, t, y, box);
      end
    end
    if (sx != 0) begin
      total = 128;
      for (int h = 0; h < htaps; h++) total += longint'(hw[h]) * vert[h];
      value = int'(total >>> 8);
    end else begin
      value = vert[0];
    end
    return value;
  endfunction

  function automatic int clamp_out(int value, bit unit_range, bit clamp_8b);
    int low = unit_range ? 0 : -98303;
    int high = unit_range ? 65535 : 163837;
    if (value < low) value = low;
    if (value > high) value = high;
    if (clamp_8b) begin
      int r = ((value + 128) >>> 8) <<< 8;
      if (r > high) r -= 256;
      if (r < low) r += 256;
      value = r;
    end
    return value;
  endfunction

  // FP16 pixel after the slot's special-value mode, and its warnings
  function automatic logic [15:0] fp16_value(int slot, int x, int y, int comp,
                                             inout afl_fp16_warn_t warn);
    int addr = y * pitch[slot][0] + 8 * x + 2 * comp;
    logic [15:0] v = {mem[slot][0][addr+1], mem[slot][0][addr]};
    bit is_inf = v[14:10] == 5'h1F && v[9:0] == 0;
    bit is_nan = v[14:10] == 5'h1F && v[9:0] != 0;
    afl_fp16_mode_e mode = cfg.cfg.slot[slot].ctrl.fp16_mode;
    warn.nan |= is_nan;
    warn.pos_inf |= is_inf && !v[15];
    warn.neg_inf |= is_inf && v[15];
    if (mode == FP16_SET_ZERO && (is_inf || is_nan)) return 16'h0000;
    if (mode == FP16_CLIP && is_nan) return 16'h0000;
    if (mode == FP16_CLIP && is_inf) return v[15] ? 16'hFBFF : 16'h7BFF;
    return v;
  endfunction

  function automatic afl_fp_comp_t model(afl_fp_req_t req);
    afl_fp_comp_t item = '0;
    afl_slot_cfg_t s = cfg.cfg.slot[req.slot];
    afl_format_e f = s.fmt.pixel_format;
    bit replicate = s.ctrl.bit_pad_mode == BIT_PAD_MSB;
    item.nofetch = req.nofetch;
    item.slot = req.slot;
    item.plane = req.plane;
    item.rec = req.rec;
    if (req.nofetch) return item;
    for (int r = 0; r < FP_ROWS; r++) begin
      for (int c = 0; c < FP_COLS; c++) begin
        int x = int'(req.x) + c;
        int y = int'(req.y) + r;
        int luma;
        if (x < int'(req.clamp.x0)) x = int'(req.clamp.x0);
        if (x > int'(req.clamp.x1) - 1) x = int'(req.clamp.x1) - 1;
        if (y < int'(req.clamp.y0)) y = int'(req.clamp.y0);
        if (y > int'(req.clamp.y1) - 1) y = int'(req.clamp.y1) - 1;
        if (f == FMT_FP16_RGBA) begin
          afl_fp16_warn_t special = '0;
          afl_strip_rec_t strip = afl_strip_rec_t'(req.rec);
          for (int comp = 0; comp < 4; comp++) begin
            item.pixel[FP_COLS*r+c][comp] = SRC_COMP_W'(fp16_value(req.slot, x, y, comp, special));
          end
          if (strip.strip) item.special[FP_COLS*r+c] = special;
          continue;
        end
        luma = widen_value(raw_value(req.slot, 0, x, y, 0), depth_of(f), replicate);
        item.pixel[FP_COLS*r+c][1] =
            SRC_COMP_W'(clamp_out(luma, s.ctrl.cups_clamp_mode, s.ctrl.cups_8b_clamp));
        item.pixel[FP_COLS*r+c][2] = SRC_COMP_W
            '(clamp_out(upsample(req.slot, 0, x, y), s.ctrl.cups_clamp_mode, s.ctrl.cups_8b_clamp));
        item.pixel[FP_COLS*r+c][0] = SRC_COMP_W
            '(clamp_out(upsample(req.slot, 1, x, y), s.ctrl.cups_clamp_mode, s.ctrl.cups_8b_clamp));
        item.pixel[FP_COLS*r+c][3] = SRC_COMP_W'(65535);
      end
    end
    return item;
  endfunction

  // -------------------------------------------------------------------------
  // Behavioural surface cache: footprint columns of the cache's width
  // -------------------------------------------------------------------------
  afl_fp_data_t cache_q[$];
  bit data_held;
  int cache_ready_at[$];

  function automatic afl_fp_data_t cache_read(afl_fp_req_t req);
    afl_fp_data_t data = '0;
    afl_format_e f = cfg.cfg.slot[req.slot].fmt.pixel_format;
    int bpp = 1 << bytes_per_pixel_log2(f, req.plane);
    data.cups = req.cups;
    data.nofetch = req.nofetch;
    data.slot = req.slot;
    data.plane = req.plane;
    data.rec = req.rec;
    if (req.nofetch) return data;
    for (int r = 0; r < FP_ROWS; r++) begin
      for (int c = 0; c < FP_COLS; c++) begin
        int x = int'(req.x) + c;
        int y = int'(req.y) + r;
        if (x < int'(req.clamp.x0)) x = int'(req.clamp.x0);
        if (x > int'(req.clamp.x1) - 1) x = int'(req.clamp.x1) - 1;
        if (y < int'(req.clamp.y0)) y = int'(req.clamp.y0);
        if (y > int'(req.clamp.y1) - 1) y = int'(req.clamp.y1) - 1;
        for (int j = 0; j < bpp; j++) begin
          int addr = y * pitch[req.slot][req.plane] + x * bpp + j;
          // Reads may reach the end of the 32-byte word holding the padded width
          int limit = (plane_w[req.slot][req.plane] * sample_bytes(f, req.plane) + 31) / 32 * 32;
          if (x < 0 || y < 0 || y >= plane_h[req.slot][req.plane] || x * bpp + j >= limit) begin
            errors++;
            $error("read outside plane %0d of slot %0d at column %0d row %0d", req.plane, req.slot,
                   x, y);
          end else begin
            data.data[8*(FP_PIXEL_BYTES*(FP_COLS*r+c)+j)+:8] = mem[req.slot][req.plane][addr];
          end
        end
      end
    end
    if (req.plane != 0) windows++;
    return data;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (req_s.valid && req_s.ready) begin
      cache_q.push_back(cache_read(req_s.data));
      cache_ready_at.push_back(cycle + CacheLatency);
    end
    data_held = data_s.valid && !data_s.ready;
    if (data_s.valid && data_s.ready) begin
      void'(cache_q.pop_front());
      void'(cache_ready_at.pop_front());
    end
  end

  always @(negedge clk) begin
    req_s.ready = rst_n && cache_q.size() < 16;
    // Valid holds until taken
    if (!data_held) begin
      data_s.valid = rst_n && cache_q.size() != 0 && cycle >= cache_ready_at[0] &&
          $urandom_range(0, 99) < cache_rate;
    end
    data_s.data  = cache_q.size() != 0 ? cache_q[0] : '0;
    comp_s.ready = $urandom_range(0, 99) < out_rate;
  end

  // Unpack raises no warning of its own for these records
  always @(posedge clk) begin
    if (rst_n && status.warn_unpack != '0) begin
      errors++;
      $error("warning %b with none expected", status.warn_unpack);
    end
  end

  // Output check
  always @(posedge clk) begin
    if (rst_n && comp_s.valid && comp_s.ready) begin
      afl_fp_comp_t want;
      if (expected.size() == 0) begin
        errors++;
        $error("output with nothing expected");
      end else begin
        want = expected.pop_front();
        if (comp_s.data.nofetch != want.nofetch || comp_s.data.slot != want.slot
            || comp_s.data.rec != want.rec) begin
          errors++;
          $error("record mismatch: slot %0d nofetch %0d, expected slot %0d nofetch %0d",
                 comp_s.data.slot, comp_s.data.nofetch, want.slot, want.nofetch);
        end else if (comp_s.data.special !== want.special) begin
          errors++;
          $error("slot %0d: specials %h, expected %h", want.slot, comp_s.data.special,
                 want.special);
        end else if (!want.nofetch) begin
          for (int i = 0; i < FP_PIXELS; i++) begin
            if (want.special[i] != '0) specials++;
            for (int comp = 0; comp < 4; comp++) begin
              if (comp_s.data.pixel[i][comp] !== want.pixel[i][comp]) begin
                if (errors < 20) begin
                  $error("slot %0d format %0d pixel %0d comp %0d: got %0d expected %0d", want.slot,
                         cfg.cfg.slot[want.slot].fmt.pixel_format, i, comp,
                         $signed(comp_s.data.pixel[i][comp]), $signed(want.pixel[i][comp]));
                end
                errors++;
              end
            end
          end
          checked++;
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Jobs
  // -------------------------------------------------------------------------
  task automatic set_slot(int slot);
    afl_format_e f = $urandom_range(0, 3) == 0 ? FMT_FP16_RGBA : Formats[$urandom_range(0, 23)];
    int sx = sub_x_of(f);
    int sy = sub_y_of(f);
    int w = $urandom_range(24, MaxW);
    int h = $urandom_range(12, MaxH);
    int left;
    int top;
    int right;
    int bottom;
    afl_slot_cfg_t s = '0;
    s.ctrl.enable = 1'b1;
    s.ctrl.geo_mode = GEO_SCALE;
    s.ctrl.bit_pad_mode = afl_bit_pad_e'($urandom_range(0, 2));
    s.ctrl.fp16_mode = afl_fp16_mode_e'($urandom_range(0, 2));
    s.ctrl.cups_clamp_mode = $urandom_range(0, 1);
    s.ctrl.cups_8b_clamp = $urandom_range(0, 3) == 0;
    s.ctrl.cups_coeff_override = $urandom_range(0, 2) == 0;
    s.fmt.pixel_format = f;
    s.fmt.chroma_loc_h = 2'($urandom_range(0, 2));
    s.fmt.chroma_loc_v = 2'($urandom_range(0, 2));
    s.sclr.chroma_length_x = $urandom_range(0, 1) ? FILTER_5TAP : FILTER_2TAP;
    s.sclr.chroma_length_y = $urandom_range(0, 1) ? FILTER_5TAP : FILTER_2TAP;
    for (int i = 0; i < 20; i++) begin
      // Mostly plausible filters, sometimes extremes that saturate
      s.cups_coeff[i] = $urandom_range(0, 3) == 0 ? 16'($urandom()) :
          16'($urandom_range(0, 200) - 40);
    end
    s.img_width = 16'(w - 1);
    s.img_height = 16'(h - 1);
    left = $urandom_range(0, w / 3);
    top = $urandom_range(0, h / 3);
    right = $urandom_range(left + 8, w);
    bottom = $urandom_range(top + 6, h);
    if (sx != 0) left &= ~1;
    if (sy != 0) top &= ~1;
    s.src_rect.left = 32'(left << 16) | ($urandom_range(0, 1) ? 32'($urandom_range(0, 65535)) : 0);
    s.src_rect.top = 32'(top << 16) | ($urandom_range(0, 1) ? 32'($urandom_range(0, 65535)) : 0);
    s.src_rect.right = 32'(right << 16) -
        ($urandom_range(0, 1) ? 32'($urandom_range(0, 32767)) : 0);
    s.src_rect.bottom = 32'(bottom << 16) -
        ($urandom_range(0, 1) ? 32'($urandom_range(0, 32767)) : 0);
    s.luma_wpad = 16'(w - 1 + $urandom_range(0, 3));
    s.luma_hpad = 16'(h - 1 + $urandom_range(0, 2));
    s.chroma_wpad = 16'(((w + sx) >> sx) - 1 + $urandom_range(0, 3));
    s.chroma_hpad = 16'(((h + sy) >> sy) - 1 + $urandom_range(0, 2));
    for (int p = 0; p < PLANES; p++) begin
      int samples = p == 0 ? int'(s.luma_wpad) + 1 : int'(s.chroma_wpad) + 1;
      int rows = p == 0 ? int'(s.luma_hpad) + 1 : int'(s.chroma_hpad) + 1;
      int row_bytes = samples * sample_bytes(f, p);
      pitch[slot][p] = ((row_bytes + 31) / 32 + $urandom_range(0, 1)) * 32;
      plane_w[slot][p] = samples;
      plane_h[slot][p] = rows;
      mem[slot][p] = new[pitch[slot][p] * rows];
      for (int i = 0; i < pitch[slot][p] * rows; i++) mem[slot][p][i] = 8'($urandom());
      // FP16 surfaces hold a special value in about one pixel of 40
      if (f == FMT_FP16_RGBA && p == 0) begin
        for (int i = 1; i < pitch[slot][p] * rows; i += 2) begin
          if (mem[slot][p][i][6:2] == 5'h1F) mem[slot][p][i][6:2] = 5'h1E;
        end
        for (int i = 0; i + 8 <= pitch[slot][p] * rows; i += 8) begin
          if ($urandom_range(0, 39) == 0) begin
            int k = i + 2 * $urandom_range(0, 3);
            mem[slot][p][k+1][6:2] = 5'h1F;
            mem[slot][p][k+1][1:0] = '0;
            mem[slot][p][k] = $urandom_range(0, 1) ? 8'h00 : 8'($urandom_range(1, 255));
          end
        end
      end
      s.plane_pitch[p] = 32'(pitch[slot][p]);
      s.plane_addr[p]  = 64'('h1000_0000 * (slot + 1) + 'h100_0000 * p);
    end
    cfg.cfg.slot[slot] = s;
    slot_on[slot] = 1'b1;
  endtask

  // Luma request inside the slot's luma box, as the geometry engine cuts it
  task automatic send(int slot, int x, int y, int span_x, int span_y);
    afl_slot_cfg_t s = cfg.cfg.slot[slot];
    int lx0 = int'(s.src_rect.left >> 16);
    int lx1 = int'((s.src_rect.right + 32'hFFFF) >> 16) - 1;
    int ly0 = int'(s.src_rect.top >> 16);
    int ly1 = int'((s.src_rect.bottom + 32'hFFFF) >> 16) - 1;
    int tap_x0 = x;
    int tap_x1 = x + span_x - 1;
    int tap_y0 = y;
    int tap_y1 = y + span_y - 1;
    afl_fp_req_t req = '0;
    req.slot = SLOT_W'(slot);
    req.nofetch = $urandom_range(0, 99) < 4;
    req.x = (COORD_W + 1)'(x - $urandom_range(0, FP_COLS - span_x));
    req.y = (COORD_W + 1)'(y - $urandom_range(0, FP_ROWS - span_y));
    if (tap_x0 < lx0) tap_x0 = lx0;
    if (tap_x0 > lx1) tap_x0 = lx1;
    if (tap_x1 < lx0) tap_x1 = lx0;
    if (tap_x1 > lx1) tap_x1 = lx1;
    if (tap_y0 < ly0) tap_y0 = ly0;
    if (tap_y0 > ly1) tap_y0 = ly1;
    if (tap_y1 < ly0) tap_y1 = ly0;
    if (tap_y1 > ly1) tap_y1 = ly1;
    req.clamp.x0 = COORD_W'(tap_x0);
    req.clamp.x1 = COORD_W'(tap_x1 + 1);
    req.clamp.y0 = COORD_W'(tap_y0);
    req.clamp.y1 = COORD_W'(tap_y1 + 1);
    // Footprint record: the strip bit clear, and no lane served, so FP16
    // slots expect no warning
    for (int i = 0; i < FP_REC_W / 32; i++) req.rec[32*i+:32] = $urandom();
    req.rec[FP_REC_W-1] = 1'b0;
    begin
      afl_src_rec_t rec = afl_src_rec_t'(req.rec);
      rec.plan.part_lanes = '0;
      req.rec = rec;
    end
    drive(req);
  endtask

  task automatic drive(afl_fp_req_t req);
    expected.push_back(model(req));
    while ($urandom_range(0, 99) >= in_rate) @(negedge clk);
    luma_s.valid = 1'b1;
    luma_s.data  = req;
    @(posedge clk);
    while (!luma_s.ready) @(posedge clk);
    @(negedge clk);
    luma_s.valid = 1'b0;
  endtask

  // Strip segment record: take with a footprint of band_rows rows from the
  // band's top row, or a nofetch record with a plan only
  task automatic send_segment(int slot, int x, int top, int band_rows, int cols, bit take);
    afl_slot_cfg_t s = cfg.cfg.slot[slot];
    int lx0 = int'(s.src_rect.left >> 16);
    int lx1 = int'((s.src_rect.right + 32'hFFFF) >> 16) - 1;
    int x0 = x < lx0 ? lx0 : x > lx1 ? lx1 : x;
    int last = x + int'(FP_COLS) - 1;
    int x1 = last < lx0 ? lx0 : last > lx1 ? lx1 : last;
    afl_strip_rec_t rec;
    afl_fp_req_t req = '0;
    for (int i = 0; i < FP_REC_W / 32; i++) rec[32*i+:32] = $urandom();
    rec.strip = 1'b1;
    rec.seg.take = take;
    rec.seg.band_rows = STRIP_BAND_W'(band_rows);
    rec.seg.cols = (FP_COL_W + 1)'(cols);
    rec.seg.fp16 = s.fmt.pixel_format == FMT_FP16_RGBA;
    req.slot = SLOT_W'(slot);
    req.nofetch = !take;
    req.x = (COORD_W + 1)'(x);
    req.y = (COORD_W + 1)'(top);
    req.clamp.x0 = COORD_W'(x0);
    req.clamp.x1 = COORD_W'(x1 + 1);
    req.clamp.y0 = COORD_W'(top);
    req.clamp.y1 = COORD_W'(top + band_rows);
    req.rec = rec;
    if (take) begin
      segments++;
      if (band_rows <= 2) short_bands++;
      if (last < lx0 || x > lx1) outside_segments++;
    end
    drive(req);
  endtask

  // A pass on the strip path: its window's columns (reaching up to taps - 1
  // columns past the source box on either side) in segments of eight, band
  // by band over the walked rows
  task automatic strip_pass(int slot);
    afl_slot_cfg_t s = cfg.cfg.slot[slot];
    int lx0 = int'(s.src_rect.left >> 16);
    int lx1 = int'((s.src_rect.right + 32'hFFFF) >> 16) - 1;
    int ly0 = int'(s.src_rect.top >> 16);
    int ly1 = int'((s.src_rect.bottom + 32'hFFFF) >> 16) - 1;
    int choice = $urandom_range(0, 3);
    int taps = choice == 0 ? 1 : choice == 1 ? 2 : choice == 2 ? 5 : 10;
    int band_max = taps == 10 ? 2 : $urandom_range(1, 5);
    int col_lo = lx0 - taps + 1 + $urandom_range(0, lx1 - lx0 + taps - 1);
    int col_hi = col_lo + $urandom_range(0, 40);
    int lo = $urandom_range(ly0, ly1);
    int hi = lo + $urandom_range(0, 12);
    if (col_hi > lx1 + taps - 1) col_hi = lx1 + taps - 1;
    if (col_hi < col_lo) col_hi = col_lo;
    if (hi > ly1) hi = ly1;
    // A pass without rows sends one record with neither take nor write
    if ($urandom_range(0, 19) == 0) begin
      send_segment(slot, col_lo, lo, 1, 1, 1'b0);
      return;
    end
    for (int top = lo; top <= hi;) begin
      int band_rows = $urandom_range(1, band_max);
      if (top + band_rows - 1 > hi) band_rows = hi - top + 1;
      for (int x = col_lo; x <= col_hi; x += FP_COLS) begin
        int cols = col_hi - x + 1 > int'(FP_COLS) ? int'(FP_COLS) : col_hi - x + 1;
        send_segment(slot, x, top, band_rows, cols, 1'b1);
        repeat ($urandom_range(
            0, 3
        ) == 0 ? $urandom_range(
            1, 2
        ) : 0) begin
          send_segment(slot, x, top, band_rows, cols, 1'b0);
        end
      end
      top += band_rows;
    end
  endtask

  // Raster walks over the source with the tap spans of 1:1, upscale and warp
  task automatic run_job(int job, int slots);
    for (int s = 0; s < NUM_SLOTS; s++) slot_on[s] = 1'b0;
    cfg.cfg = afl_desc_t'(0);
    for (int s = 0; s < slots; s++) set_slot(s);
    @(negedge clk);
    cfg.job_start = 1'b1;
    @(negedge clk);
    cfg.job_start = 1'b0;
    for (int pass = 0; pass < 6; pass++) begin
      int slot = $urandom_range(0, slots - 1);
      afl_slot_cfg_t s = cfg.cfg.slot[slot];
      int lx0 = int'(s.src_rect.left >> 16) - 3;
      int lx1 = int'((s.src_rect.right + 32'hFFFF) >> 16) + 2;
      int ly0 = int'(s.src_rect.top >> 16) - 2;
      int ly1 = int'((s.src_rect.bottom + 32'hFFFF) >> 16) + 1;
      int kind = $urandom_range(0, 2);
      int span_x = kind == 0 ? 4 : kind == 1 ? $urandom_range(2, 8) : $urandom_range(4, 8);
      int span_y = kind == 0 ? 1 : kind == 1 ? $urandom_range(1, 5) : $urandom_range(4, 5);
      int step_x = kind == 0 ? 4 : $urandom_range(1, 4);
      int rows = $urandom_range(2, 6);
      int y = $urandom_range(ly0, ly1);
      if ($urandom_range(0, 1) == 0) begin
        strip_pass(slot);
        continue;
      end
      for (int row = 0; row < rows; row++) begin
        for (int x = lx0; x <= lx1; x += step_x) begin
          int jitter = kind == 2 ? $urandom_range(0, 2) - 1 : 0;
          send(slot, x, y + jitter, span_x, span_y);
        end
        y += kind == 0 ? 1 : $urandom_range(0, 2);
        if (y > ly1) y = ly0;
      end
    end
    while (expected.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  // Watchdog
  initial begin
    repeat (TimeoutCycles) @(posedge clk);
    $fatal(1, "tb_afl_unpack_cups: watchdog expired with %0d outputs expected", expected.size());
  end

  initial begin
    int jobs;
    errors = 0;
    checked = 0;
    windows = 0;
    segments = 0;
    short_bands = 0;
    outside_segments = 0;
    specials = 0;
    cycle = 0;
    in_rate = 100;
    out_rate = 100;
    cache_rate = 100;
    luma_s.valid = 1'b0;
    luma_s.data = '0;
    cfg.cfg = afl_desc_t'(0);
    cfg.job_start = 1'b0;
    cfg.job_active = 1'b0;
    cfg.stop = 1'b0;
    cfg.surface_id = '0;
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 24;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    for (int job = 0; job < jobs; job++) begin
      in_rate = job < 2 ? 100 : $urandom_range(30, 100);
      out_rate = job < 2 ? 100 : $urandom_range(30, 100);
      cache_rate = job < 2 ? 100 : $urandom_range(30, 100);
      run_job(job, $urandom_range(1, NUM_SLOTS));
    end
    if (short_bands == 0 || outside_segments == 0 || specials == 0) begin
      errors++;
      $error("%0d segments in bands of one or two rows, %0d outside the box, %0d special pixels",
             short_bands, outside_segments, specials);
    end
    if (errors != 0) begin
      $fatal(1, "tb_afl_unpack_cups: %0d errors in %0d footprints", errors, checked);
    end
    $display("unpack: %0d footprints checked, %0d chroma windows read", checked, windows);
    $display(
        "unpack: %0d strip segments, %0d in bands of one or two rows, %0d outside the box, %0d special pixels",
        segments, short_bands, outside_segments, specials);
    $display("PASS");
    $finish;
  end

endmodule
