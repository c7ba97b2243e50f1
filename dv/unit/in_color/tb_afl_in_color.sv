// Unit test of afl_in_color, first with every stage bypassed, then with the
// matrices and the direct PQ and inverse PQ scalings drawn per slot, and last
// with the tone map on loaded curves, one job per round
module tb_afl_in_color;
  import afl_pkg::*;
  import afl_fp16_model_pkg::*;
  import afl_model_pkg::*;
  import afl_in_color_tb_pkg::*;

  localparam int unsigned Quads = 20000;
  localparam int unsigned ChainQuads = 8000;
  localparam int unsigned ChainRounds = 16;
  localparam int unsigned TimeoutCycles = 400_000;

  logic clk;
  logic rst_n;

  afl_cfg_if cfg (.clk(clk));
  afl_status_if status (.clk(clk));
  afl_tbl_wr_if tbl (.clk(clk));
  afl_stream_if #(.T(afl_src_quad_t)) quad_in (.clk(clk));
  afl_stream_if #(.T(afl_quad_pix_t)) quad_out (.clk(clk));

  afl_in_color u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg),
      .quad_in (quad_in),
      .quad_out(quad_out),
      .tbl     (tbl),
      .status  (status)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (TimeoutCycles) @(posedge clk);
    $fatal(1, "tb_afl_in_color: watchdog expired");
  end

  afl_quad_pix_t expected[$];
  int errors;
  int checked;
  int ready_percent;
  bit chain_phase;

  function automatic afl_quad_pix_t predict(input afl_quad_pix_t item);
    afl_quad_pix_t result;
    result = item;
    if (cfg.cfg.slot[item.quad.slot].fmt.pixel_format != FMT_FP16_RGBA) begin
      for (int i = 0; i < PPC; i++) begin
        for (int c = 0; c < 4; c++) begin
          result.pixel[i][c] = from_u16(item.pixel[i][c]);
        end
      end
    end
    return result;
  endfunction

  // Chain model: domain change, RGB to LMS, direct PQ, the two P matrices,
  // direct inverse PQ and LMS to RGB with its noise threshold (the direct
  // scalings come from afl_in_color_tb_pkg)

  // FP32 to FP16 keeping a NaN's payload, so FP16 NaN sources pass unchanged
  function automatic bit [15:0] narrow(bit [31:0] value);
    if (value[30:23] == 8'hFF && value[22:0] != 0) begin
      return {value[31], 5'h1F, value[22:13] == 0 ? 10'h200 : value[22:13]};
    end
    return afl_ref_color::narrow(value);
  endfunction

  function automatic afl_quad_pix_t predict_chain(input afl_src_quad_t item);
    afl_quad_pix_t result;
    afl_slot_cfg_t slot;
    int matrix[12];
    slot = cfg.cfg.slot[item.quad.slot];
    result.quad = item.quad;
    for (int i = 0; i < PPC; i++) begin
      bit [31:0] light[3];
      longint p[3];
      longint mixed[3];
      bit fp16_source;
      fp16_source = slot.fmt.pixel_format == FMT_FP16_RGBA;
      for (int c = 0; c < 4; c++) begin
        bit [15:0] half;
        half = fp16_source ? item.pixel[i][c][15:0] :
            afl_ref_color::from_code(int'($signed(item.pixel[i][c])));
        if (c == 3) result.pixel[i][3] = half;
        else light[c] = afl_ref_color::widen(half);
      end
      if (slot.ctrl.fitp_csc0_en) begin
        bit [31:0] lms[3];
        foreach (matrix[k]) matrix[k] = int'(slot.fitp_csc0[k]);
        for (int c = 0; c < 3; c++) begin
          lms[c] = afl_ref_color::special32(afl_ref_color::float_matrix(matrix, c, light, 1'b0),
                                            slot.ctrl.fp16_mode);
        end
        light = lms;
      end
      if (slot.ctrl.fitp_lut_en) begin
        for (int c = 0; c < 3; c++)
        p[c] = pq_scaling(light[c], slot.fitp_fp_norm, slot.fitp.mirror);
        if (slot.ctrl.fitp_csc1_en) begin
          foreach (matrix[k]) matrix[k] = int'(slot.fitp_csc1[k]);
          for (int c = 0; c < 3; c++)
          mixed[c] = afl_ref_color::fixed_matrix(matrix, c, p, afl_color_pkg::P_W);
          p = mixed;
        end
        if (slot.ctrl.tone_map_en) tone_step(item.quad.slot, p);
        if (slot.ctrl.bitp_csc0_en) begin
          foreach (matrix[k]) matrix[k] = int'(slot.bitp_csc0[k]);
          for (int c = 0; c < 3; c++)
          mixed[c] = afl_ref_color::fixed_matrix(matrix, c, p, afl_color_pkg::P_W);
          p = mixed;
        end
        for (int c = 0; c < 3; c++) begin
          light[c] = inverse_pq_scaling(p[c], slot.bitp.fp_scale, slot.bitp.mirror);
        end
      end
      for (int c = 0; c < 3; c++) begin
        bit [15:0] rgb;
        if (slot.ctrl.bitp_csc1_en) begin
          foreach (matrix[k]) matrix[k] = int'(slot.bitp_csc1[k]);
          rgb = 16'(afl_ref_color::float_matrix(matrix, c, light, 1'b1));
          // noise threshold, compared in units of 2^-24
          if (rgb[14:10] != 5'h1F && (rgb[14:10] == 0 ? longint'(rgb[9:0]) :
              longint'({1'b1, rgb[9:0]}) << (rgb[14:10] - 1)) < longint'(slot.bitp.noise_threshold) * 2048) begin
            rgb = '0;
          end
          rgb = afl_fp16::special(rgb, slot.ctrl.fp16_mode);
        end else begin
          rgb = narrow(light[c]);
        end
        result.pixel[i][c] = rgb;
      end
    end
    return result;
  endfunction

  function automatic int random_coefficient();
    case ($urandom_range(
        0, 9
    ))
      0: return 0;
      1: return 65536;
      2: return int'($urandom()) >>> $urandom_range(0, 8);
      3: return int'($urandom()) >>> $urandom_range(20, 28);
      default: return int'($urandom()) >>> $urandom_range(12, 16);
    endcase
  endfunction

  function automatic bit [15:0] random_scale();
    bit [15:0] scale;
    scale = 16'($urandom());
    case ($urandom_range(
        0, 11
    ))
      0: scale[14:0] = 15'h7C00;
      1: scale[14:0] = '0;
      2: scale[14:10] = '0;
      3: scale[14:10] = 5'h1F;
      4: scale[14:10] = 5'($urandom_range(26, 30));
      default: scale[14:10] = 5'($urandom_range(5, 28));
    endcase
    return scale;
  endfunction

  // Slot settings of the chain phase, kept to the configuration check's
  // color-chain rule and without curves
  task automatic draw_chain(int s);
    afl_slot_cfg_t slot;
    slot = cfg.cfg.slot[s];
    slot.fmt.pixel_format = $urandom_range(0, 2) == 0 ? FMT_FP16_RGBA : FMT_A8R8G8B8;
    slot.ctrl.fp16_mode = afl_fp16_mode_e'($urandom_range(0, 2));
    slot.ctrl.fitp_csc0_en = $urandom_range(0, 3) != 0;
    slot.ctrl.fitp_lut_en = $urandom_range(0, 5) != 0;
    slot.ctrl.bitp_lut_en = slot.ctrl.fitp_lut_en;
    slot.ctrl.fitp_csc1_en = slot.ctrl.fitp_lut_en && $urandom_range(0, 1);
    slot.ctrl.bitp_csc0_en = slot.ctrl.fitp_lut_en && $urandom_range(0, 1);
    slot.ctrl.bitp_csc1_en = $urandom_range(0, 5) != 0;
    slot.fitp.tfsel = 2'd2;
    slot.fitp.mirror = $urandom_range(0, 1);
    slot.fitp.interp = $urandom_range(0, 1);
    slot.bitp.tfsel = 2'd2;
    slot.bitp.mirror = $urandom_range(0, 1);
    slot.bitp.interp = $urandom_range(0, 1);
    slot.bitp.fp_scale = random_scale();
    slot.bitp.noise_threshold = $urandom_range(0, 3) == 0 ? 6'd0 : 6'($urandom());
    slot.fitp_fp_norm = $urandom_range(0, 2) == 0 ? 32'h0100_0000 << $urandom_range(0, 7) :
        $urandom();
    for (int k = 0; k < 12; k++) begin
      slot.fitp_csc0[k] = random_coefficient();
      slot.fitp_csc1[k] = random_coefficient();
      slot.bitp_csc0[k] = random_coefficient();
      slot.bitp_csc1[k] = random_coefficient();
    end
    // Now and then P values past 1.0 and a large scale, so LMS to RGB sees
    // inputs beyond 2^16 through small coefficients
    if ($urandom_range(0, 3) == 0) begin
      slot.bitp.fp_scale[14:10] = 5'($urandom_range(27, 30));
      for (int k = 0; k < 12; k++) begin
        slot.fitp_csc1[k] = k % 5 == 0 ? 32'($urandom_range(65536, 8 * 65536)) : '0;
        slot.bitp_csc1[k] = int'($urandom()) >>> $urandom_range(22, 28);
      end
    end
    cfg.cfg.slot[s] = slot;
  endtask

  // Source words of the chain phase: signed codes over the clamp range, or
  // FP16 patterns with special values
  function automatic afl_comp_t random_word(bit fp16_source);
    bit [15:0] half;
    if (fp16_source) begin
      half = 16'($urandom());
      case ($urandom_range(
          0, 15
      ))
        0: half[14:10] = 5'h1F;
        1: half[14:0] = '0;
        2: half[14:10] = 5'($urandom_range(0, 4));
        default: half[14:10] = 5'($urandom_range(5, 17));
      endcase
      return afl_comp_t'(half);
    end
    case ($urandom_range(
        0, 7
    ))
      0: return afl_comp_t'(-$urandom_range(0, 98303));
      1: return afl_comp_t'($urandom_range(0, 300));
      2: return afl_comp_t'($urandom_range(65535, 163837));
      default: return afl_comp_t'($urandom_range(0, 65535));
    endcase
  endfunction

  // Tone map phase

  localparam int unsigned ToneRounds = 10;
  localparam int unsigned ToneQuads = 320;
  localparam int unsigned ToneStartCycles = 64;
  localparam longint PLow = -(64'sd1 <<< 27);
  localparam longint PHigh = (64'sd1 <<< 27) - 1;
  localparam longint WindowCenter = 1024;

  // Chroma classes at the tone map, as the unsaturated product falls
  typedef enum int {
    BELOW_LOW,
    AT_LOW,
    NEGATIVE_INSIDE,
    POSITIVE_INSIDE,
    AT_HIGH,
    ABOVE_HIGH,
    CHROMA_CLASSES
  } chroma_class_e;

  string class_names[CHROMA_CLASSES] = '{
      "below the low limit",
      "at the low limit",
      "negative inside",
      "positive inside",
      "at the high limit",
      "above the high limit"
  };
  afl_slot_color tone_color[NUM_SLOTS];
  bit tone_directed;
  int chroma_hits[2][CHROMA_CLASSES];

  // Colour correction factor G for a given I, read back through a chroma of 1.0
  function automatic longint tone_factor(int s, longint intensity);
    longint probe[3];
    probe[0] = 65536;
    probe[1] = intensity;
    probe[2] = 0;
    afl_ref_color::tone_map(tone_color[s], probe);
    return probe[0];
  endfunction

  function automatic chroma_class_e classify(longint chroma, longint factor);
    longint unsaturated;
    unsaturated = (chroma * factor + 32768) >>> 16;
    if (unsaturated < PLow) return BELOW_LOW;
    if (unsaturated == PLow) return AT_LOW;
    if (unsaturated < 0) return NEGATIVE_INSIDE;
    if (unsaturated < PHigh) return POSITIVE_INSIDE;
    if (unsaturated == PHigh) return AT_HIGH;
    return ABOVE_HIGH;
  endfunction

  // Model step between L'M'S' to ICtCp and ICtCp to L'M'S'
  function automatic void tone_step(int s, ref longint p[3]);
    longint factor;
    factor = tone_factor(s, p[1]);
    chroma_hits[0][classify(p[0], factor)]++;
    chroma_hits[1][classify(p[2], factor)]++;
    afl_ref_color::tone_map(tone_color[s], p);
  endfunction

  function automatic afl_mat34_t with_row(afl_mat34_t matrix, int row, int c0, int c1, int c2,
                                          int offset);
    matrix[4*row+0] = c0;
    matrix[4*row+1] = c1;
    matrix[4*row+2] = c2;
    matrix[4*row+3] = offset;
    return matrix;
  endfunction

  function automatic bit [15:0] tone_bound();
    case ($urandom_range(
        0, 5
    ))
      0: return 16'($urandom());
      1: return 16'h0000;
      default: return 16'($urandom_range(0, 16383));
    endcase
  endfunction

  function automatic void draw_regions(afl_slot_color color);
    bit [15:0] bounds[$];
    color.cc_mode = 2'($urandom_range(0, 3));
    for (int r = 0; r < 3; r++) begin
      color.cc_weight0[r]   = 9'($urandom());
      color.cc_weight1[r]   = $urandom_range(0, 2) == 0 ? 9'd0 : 9'($urandom());
      color.cc_threshold[r] = 8'($urandom());
    end
    for (int k = 0; k < 4; k++) bounds.push_back(tone_bound());
    if ($urandom_range(0, 3) != 0) bounds.sort();
    color.lt_end   = bounds[0];
    color.mt_start = bounds[1];
    color.mt_end   = bounds[2];
    color.ht_start = bounds[3];
  endfunction

  // I for the directed slots, now and then inside a region gap
  function automatic longint draw_intensity(afl_slot_color color);
    case ($urandom_range(
        0, 7
    ))
      0: return -longint'($urandom_range(0, 1 << 20));
      1: return (64'sd1 <<< 24) + $urandom_range(0, 1 << 20);
      2: return (longint'(color.lt_end) << 10) + $urandom_range(0, 2047);
      3: return (longint'(color.mt_end) << 10) + $urandom_range(0, 2047);
      default: return longint'($urandom_range(0, (1 << 24) - 1));
    endcase
  endfunction

  // A directed slot holds I at one value per round, so G is known, and
  // places the chroma offsets where G times the chroma crosses a limit.
  // ICtCp to L'M'S' then moves each limit to WindowCenter, where the
  // inverse PQ scaling and the FP16 output still resolve single P steps.
  task automatic draw_tone(int s, bit directed);
    afl_slot_cfg_t slot;
    afl_slot_color color;
    afl_random_shape shape;
    longint intensity;
    longint factor;
    bit high_side[2];
    longint crossing[2];
    color = new();
    slot  = cfg.cfg.slot[s];

    // Tone curve
    if ($urandom_range(0, 1) == 0) color.tone.random_layout(1);
    if ($urandom_range(0, 2) == 0) begin
      color.tone.fill_random();
    end else begin
      shape = new(1'b0, real'($urandom_range(30, 100)) / 100.0);
      color.tone.fill(shape);
    end
    color.tone_interp = $urandom_range(0, 4) != 0;
    color.tone_valid  = $urandom_range(0, 4) != 0 ? 11'(TONE_ENTRIES) : 11'($urandom());
    draw_regions(color);
    tone_color[s] = color;

    // Stages
    slot.ctrl = '0;
    slot.ctrl.enable = 1'b1;
    slot.ctrl.fp16_mode = afl_fp16_mode_e'($urandom_range(0, 2));
    slot.ctrl.fitp_lut_en = 1'b1;
    slot.ctrl.tone_map_en = 1'b1;
    slot.ctrl.bitp_lut_en = 1'b1;
    slot.fitp.tfsel = 2'd2;
    slot.fitp.interp = $urandom_range(0, 1);
    slot.bitp.tfsel = 2'd2;
    slot.bitp.interp = $urandom_range(0, 1);
    slot.bitp.noise_threshold = '0;

    if (directed) begin
      slot.fmt.pixel_format = FMT_FP16_RGBA;
      slot.ctrl.fitp_csc1_en = 1'b1;
      slot.ctrl.bitp_csc0_en = 1'b1;
      slot.fitp.mirror = 1'b1;
      slot.bitp.mirror = 1'b1;
      slot.bitp.fp_scale = 16'h7800;
      slot.fitp_fp_norm = 32'd256;

      // G of at least 1.0, or no chroma can pass the low limit
      intensity = draw_intensity(color);
      factor = tone_factor(s, intensity);
      for (int tries = 0; tries < 40 && (factor < 65536 || factor > 4 * 65536); tries++) begin
        draw_regions(color);
        intensity = draw_intensity(color);
        factor = tone_factor(s, intensity);
      end
      if (factor < 65536 || factor > 4 * 65536) begin
        color.cc_mode = 2'd3;
        for (int r = 0; r < 3; r++) begin
          color.cc_weight0[r] = 9'($urandom_range(256, 511));
          color.cc_weight1[r] = '0;
        end
        factor = tone_factor(s, intensity);
      end

      foreach (high_side[k]) begin
        high_side[k] = $urandom_range(0, 1);
        crossing[k] = high_side[k] ? ((64'sd1 <<< 43) - 32769) / factor :
            (PLow * 65536 - 32768) / factor;
      end
      for (int row = 0; row < 3; row++) begin
        slot.fitp_csc1 = with_row(slot.fitp_csc1, row, 0, 0, 0, 0);
        slot.bitp_csc0 = with_row(slot.bitp_csc0, row, 0, 0, 0, 0);
      end
      slot.fitp_csc1 = with_row(slot.fitp_csc1, 0, 65536, 0, 0, int'(crossing[0]));
      slot.fitp_csc1 = with_row(slot.fitp_csc1, 1, 0, 0, 0, int'(intensity));
      slot.fitp_csc1 = with_row(slot.fitp_csc1, 2, 0, 0, 65536, int'(crossing[1]));
      slot.bitp_csc0 = with_row(slot.bitp_csc0, 0, 65536, 0, 0,
                                int'((high_side[0] ? -PHigh : -PLow) + WindowCenter));
      slot.bitp_csc0 = with_row(slot.bitp_csc0, 1, 0, 65536, 0, 0);
      slot.bitp_csc0 = with_row(slot.bitp_csc0, 2, 0, 0, 65536,
                                int'((high_side[1] ? -PHigh : -PLow) + WindowCenter));
    end else begin
      slot.fmt.pixel_format = $urandom_range(0, 1) == 0 ? FMT_FP16_RGBA : FMT_A8R8G8B8;
      slot.ctrl.fitp_csc0_en = $urandom_range(0, 2) == 0;
      slot.ctrl.fitp_csc1_en = $urandom_range(0, 5) != 0;
      slot.ctrl.bitp_csc0_en = $urandom_range(0, 1);
      slot.ctrl.bitp_csc1_en = $urandom_range(0, 1);
      slot.fitp.mirror = $urandom_range(0, 3) != 0;
      slot.bitp.mirror = $urandom_range(0, 3) != 0;
      slot.bitp.fp_scale = $urandom_range(0, 1) == 0 ? 16'h3C00 : random_scale();
      slot.bitp.noise_threshold = $urandom_range(0, 3) == 0 ? 6'($urandom()) : 6'd0;
      slot.fitp_fp_norm = $urandom_range(0, 2) != 0 ? 32'h0100_0000 << $urandom_range(0, 7) :
          $urandom();
      for (int k = 0; k < 12; k++) begin
        slot.fitp_csc0[k] = random_coefficient();
        slot.bitp_csc0[k] = $urandom_range(0, 1) == 0 ? (k % 5 == 0 ? 65536 : 0) :
            random_coefficient();
        slot.bitp_csc1[k] = random_coefficient();
      end

      // Chroma rows up to 8.0 and offsets up to the P range, so the
      // products reach both limits
      for (int row = 0; row < 3; row++) begin
        for (int k = 0; k < 3; k++) begin
          slot.fitp_csc1[4*row+k] = row == 1 ? random_coefficient() :
              int'($urandom()) >>> $urandom_range(12, 18);
        end
        slot.fitp_csc1[4*row+3] = $urandom_range(0, 1) == 0 ? 0 :
            int'($urandom()) >>> $urandom_range(4, 14);
      end
    end

    // Tone map fields
    slot.tm = '0;
    slot.tm.interp = color.tone_interp;
    slot.tm.cc_mode = color.cc_mode;
    slot.tm.valid_entries = color.tone_valid;
    slot.tm.lt_end = color.lt_end;
    slot.tm.mt_start = color.mt_start;
    slot.tm.mt_end = color.mt_end;
    slot.tm.ht_start = color.ht_start;
    slot.tm.lt.weight0 = color.cc_weight0[0];
    slot.tm.lt.weight1 = color.cc_weight1[0];
    slot.tm.lt.threshold = color.cc_threshold[0];
    slot.tm.mt.weight0 = color.cc_weight0[1];
    slot.tm.mt.weight1 = color.cc_weight1[1];
    slot.tm.mt.threshold = color.cc_threshold[1];
    slot.tm.ht.weight0 = color.cc_weight0[2];
    slot.tm.ht.weight1 = color.cc_weight1[2];
    slot.tm.ht.threshold = color.cc_threshold[2];
    cfg.cfg.slot[s] = slot;
  endtask

  // Header words, then entries with R, G and B in the low three halves
  task automatic load_tone_curve(int s);
    afl_curve curve;
    curve = tone_color[s].tone;
    for (int word = 0; word < 4 + TONE_ENTRIES; word++) begin
      @(negedge clk);
      tbl.valid = 1'b1;
      tbl.table_id = TABLE_TONE;
      tbl.slot = SLOT_W'(s);
      tbl.header = word < 4;
      tbl.index = TABLE_INDEX_W'(word < 4 ? word : word - 4);
      tbl.data = '0;
      if (word < 3) begin
        for (int k = 0; k < 16; k++) tbl.data[3*k+:3] = curve.lns[word][k];
      end else if (word >= 4) begin
        for (int c = 0; c < 3; c++) tbl.data[16*c+:16] = curve.value[c][word-4];
      end
    end
    @(negedge clk);
    tbl.valid = 1'b0;
  endtask

  // Directed words stay within a few P steps of the crossing
  function automatic afl_comp_t tone_word(int s, int c);
    int step;
    if (!tone_directed || c == 1 || c == 3) begin
      return random_word(cfg.cfg.slot[s].fmt.pixel_format == FMT_FP16_RGBA);
    end
    step = $urandom_range(0, 3) == 0 ? $urandom_range(0, 4096) - 2048 : $urandom_range(0, 32) - 16;
    return afl_comp_t'(afl_color_math::to_half(real'(step)));
  endfunction

  // Runs of one slot, as passes arrive
  task automatic send_tone_quads(int count);
    int s;
    int run;
    run = 0;
    for (int n = 0; n < count; n++) begin
      afl_src_quad_t wide;
      if (run == 0) begin
        s   = $urandom_range(0, NUM_SLOTS - 1);
        run = $urandom_range(1, 40);
      end
      run--;
      for (int w = 0; w < $bits(afl_src_quad_t); w += 32) begin
        wide[w+:32] = $urandom();
      end
      wide.quad.slot = SLOT_W'(s);
      for (int i = 0; i < PPC; i++) begin
        for (int c = 0; c < 4; c++) begin
          wide.pixel[i][c] = tone_word(s, c);
        end
      end
      send_quad(wide, predict_chain(wide));
    end
    @(negedge clk);
    quad_in.valid = 1'b0;
  endtask

  // One job per round: curves loaded first, quads after the tone setup
  task automatic run_tone_phase();
    for (int round = 0; round < ToneRounds; round++) begin
      bit directed;
      directed = round % 2 == 0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        draw_tone(s, directed);
        load_tone_curve(s);
      end
      @(negedge clk);
      cfg.job_start  = 1'b1;
      cfg.job_active = 1'b1;
      @(negedge clk);
      cfg.job_start = 1'b0;
      repeat (ToneStartCycles) @(negedge clk);

      tone_directed = directed;
      send_tone_quads(ToneQuads);
      while (expected.size() != 0) @(posedge clk);
      @(negedge clk);
      cfg.job_active = 1'b0;
      repeat (4) @(negedge clk);
    end

    for (int c = 0; c < 2; c++) begin
      for (int k = 0; k < CHROMA_CLASSES; k++) begin
        if (chroma_hits[c][k] == 0) begin
          errors++;
          $error("in_color: no %s chroma %s at the tone map", c == 0 ? "Cp" : "Ct", class_names[k]);
        end
      end
      $display(
          "in_color: %s classes below %0d, at low %0d, negative %0d, positive %0d, at high %0d, above %0d",
          c == 0 ? "Cp" : "Ct", chroma_hits[c][BELOW_LOW], chroma_hits[c][AT_LOW],
          chroma_hits[c][NEGATIVE_INSIDE], chroma_hits[c][POSITIVE_INSIDE],
          chroma_hits[c][AT_HIGH], chroma_hits[c][ABOVE_HIGH]);
    end
  endtask

  always @(negedge clk) begin
    quad_out.ready = $urandom_range(0, 99) < ready_percent;
  end

  always @(posedge clk) begin
    if (rst_n && quad_out.valid && quad_out.ready) begin
      if (expected.size() == 0) begin
        errors++;
        $error("in_color: unexpected output");
      end else begin
        afl_quad_pix_t want;
        want = expected.pop_front();
        checked++;
        if (quad_out.data !== want) begin
          errors++;
          if (errors < 10) begin
            $error("in_color: got %h, expected %h", quad_out.data, want);
          end
        end
      end
    end
    if (rst_n && !chain_phase && (status.warn_fitp_csc0 != '0 || status.warn_bitp_csc1 != '0)) begin
      errors++;
      $error("in_color: warning raised by a bypassed stage");
    end
  end

  // One quad in, valid withheld at random, with the output it must give
  task automatic send_quad(input afl_src_quad_t wide, input afl_quad_pix_t expectation);
    @(negedge clk);
    quad_in.valid = $urandom_range(0, 9) != 0;
    quad_in.data  = wide;
    while (!quad_in.valid) begin
      @(negedge clk);
      quad_in.valid = $urandom_range(0, 9) != 0;
    end
    expected.push_back(expectation);
    @(posedge clk);
    while (!quad_in.ready) @(posedge clk);
  endtask

  initial begin
    errors = 0;
    checked = 0;
    ready_percent = 100;
    chain_phase = 1'b0;
    quad_in.valid = 1'b0;
    quad_in.data = '0;
    tbl.valid = 1'b0;
    tbl.table_id = TABLE_EOTF;
    tbl.slot = '0;
    tbl.header = 1'b0;
    tbl.index = '0;
    tbl.data = '0;
    cfg.cfg = '0;
    cfg.job_start = 1'b0;
    cfg.job_active = 1'b0;
    cfg.stop = 1'b0;
    cfg.surface_id = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      cfg.cfg.slot[s].fmt.pixel_format = s % 2 == 0 ? FMT_A8R8G8B8 : FMT_FP16_RGBA;
      cfg.cfg.slot[s].ctrl = afl_slot_ctrl_t'($urandom());
      cfg.cfg.slot[s].ctrl.fmt_mat_en = 1'b0;
      cfg.cfg.slot[s].ctrl.eotf_en = 1'b0;
      cfg.cfg.slot[s].ctrl.fitp_csc0_en = 1'b0;
      cfg.cfg.slot[s].ctrl.fitp_lut_en = 1'b0;
      cfg.cfg.slot[s].ctrl.fitp_csc1_en = 1'b0;
      cfg.cfg.slot[s].ctrl.tone_map_en = 1'b0;
      cfg.cfg.slot[s].ctrl.bitp_csc0_en = 1'b0;
      cfg.cfg.slot[s].ctrl.bitp_lut_en = 1'b0;
      cfg.cfg.slot[s].ctrl.bitp_csc1_en = 1'b0;
    end
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    for (int n = 0; n < Quads; n++) begin
      afl_quad_pix_t item;
      afl_src_quad_t wide;
      if (n == Quads / 2) begin
        ready_percent = 60;
      end
      for (int w = 0; w < $bits(afl_quad_pix_t); w += 32) begin
        item[w+:32] = $urandom();
      end
      item.quad.slot = SLOT_W'($urandom_range(0, NUM_SLOTS - 1));
      if (n < 65536 / (4 * PPC)) begin
        item.quad.slot = '0;
        for (int i = 0; i < PPC; i++) begin
          for (int c = 0; c < 4; c++) begin
            item.pixel[i][c] = 16'((n * PPC + i) * 4 + c);
          end
        end
      end
      wide.quad = item.quad;
      for (int i = 0; i < PPC; i++) begin
        wide.pixel[i] = src_pixel_widen(item.pixel[i]);
      end
      send_quad(wide, predict(item));
    end
    @(negedge clk);
    quad_in.valid = 1'b0;
    while (expected.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);

    // Chain phase in rounds, settings drawn anew while the pipeline is empty
    chain_phase = 1'b1;
    for (int round = 0; round < ChainRounds; round++) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        draw_chain(s);
      end
      repeat (2) @(posedge clk);
      for (int n = 0; n < ChainQuads / ChainRounds; n++) begin
        afl_src_quad_t wide;
        for (int w = 0; w < $bits(afl_src_quad_t); w += 32) begin
          wide[w+:32] = $urandom();
        end
        wide.quad.slot = SLOT_W'($urandom_range(0, NUM_SLOTS - 1));
        for (int i = 0; i < PPC; i++) begin
          for (int c = 0; c < 4; c++) begin
            wide.pixel[i][c] =
                random_word(cfg.cfg.slot[wide.quad.slot].fmt.pixel_format == FMT_FP16_RGBA);
          end
        end
        send_quad(wide, predict_chain(wide));
      end
      @(negedge clk);
      quad_in.valid = 1'b0;
      while (expected.size() != 0) @(posedge clk);
    end

    run_tone_phase();

    if (errors != 0) begin
      $fatal(1, "tb_afl_in_color: %0d errors", errors);
    end
    $display("in_color: %0d quads checked", checked);
    $display("PASS");
    $finish;
  end

endmodule
