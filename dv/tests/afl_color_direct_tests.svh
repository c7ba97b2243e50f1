// Colour tests of the direct PQ transfer, the LMS to RGB noise threshold and U0.16 formatter input

// Stimulus for the direct selections and the U0.16 input
class afl_direct_stim;

  // FP16 scale of the inverse PQ: finite of either sign, subnormal, zero, infinite or NaN
  static function bit [15:0] random_scale();
    bit [15:0] sign = $urandom_range(3, 0) == 0 ? 16'h8000 : 16'h0000;
    case ($urandom_range(
        11, 0
    ))
      0: return sign;
      1: return sign | 16'h7C00;
      2: return sign | 16'(16'h7C01 + $urandom_range(16'h03FE, 0));
      3: return sign | 16'(16'h0001 + $urandom_range(16'h03FE, 0));
      4: return 16'($urandom());
      5: return 16'h3C00;
      default: return sign | 16'($urandom_range(16'h5BFF, 16'h2000));
    endcase
  endfunction

  static function bit [1:0] random_selection();
    return $urandom_range(3, 0) == 0 ? 2'($urandom_range(1, 0)) : 2'd2;
  endfunction

  // Transfer selections, scale and threshold of one slot
  static function void random_direct(afl_slot_color color);
    color.fitp_tfsel = random_selection();
    color.bitp_tfsel = random_selection();
    color.bitp_fp_scale = random_scale();
    color.bitp_noise_threshold = $urandom_range(2, 0) == 0 ? 6'd0 : 6'($urandom());
    if ($urandom_range(3, 0) == 0) color.fitp_fp_norm = 32'h8000_0000;
  endfunction

  // U0.16 code with the ends, FP16 special patterns and anything else
  static function bit [15:0] random_code();
    case ($urandom_range(
        7, 0
    ))
      0: return 16'h0000;
      1: return 16'hFFFF;
      2: return 16'(16'h7C00 + $urandom_range(16'h03FF, 0));
      3: return 16'(16'hFC00 + $urandom_range(16'h03FF, 0));
      default: return 16'($urandom());
    endcase
  endfunction

  static function void code_background(afl_job job);
    job.background_r = random_code();
    job.background_g = random_code();
    job.background_b = random_code();
  endfunction

  // Clamp limits as U0.16 codes, now and then reversed
  static function void code_clamps(afl_out_color color);
    for (int c = 0; c < 3; c++) begin
      color.clamp_min[c] = 16'($urandom_range(30000, 0));
      color.clamp_max[c] = 16'($urandom_range(65535, 20000));
    end
  endfunction

  // FP16 source components from a table, the component index stepping through it
  static function void fill_half_source(afl_job job, afl_image image, bit [15:0] values[$],
                                        int unsigned width, int unsigned height);
    afl_slot_cfg slot = job.slots[0];
    for (int unsigned y = 0; y < height; y++)
    for (int unsigned x = 0; x < width; x++)
    for (int unsigned c = 0; c < 4; c++) begin
      bit [15:0] half = c == 3 ? 16'h3C00 : values[(x+5*y+7*c)%values.size()];
      afl_addr_t address = afl_addr_t'(slot.plane_addr[0] + y * slot.plane_pitch[0] + 8 * x + 2 * c);
      image.poke(address, half[7:0]);
      image.poke(afl_addr_t'(address + 1), half[15:8]);
    end
  endfunction

endclass

// Each job is judged on its own writes: a failed job's bytes become the next job's starting point
virtual class afl_color_direct_test extends afl_color_test;

  function new(string name);
    super.new(name);
  endfunction

  function void take_memory();
    env.mem.snapshot(sb.image.expected);
  endfunction

  task run_fresh_job(afl_job job);
    take_memory();
    run_color_job(job);
  endtask

endclass

// ----------------------------------------------------------------------
// The new model arithmetic against values worked out from the specification

class afl_color_direct_model_test extends afl_color_test;
  function new();
    super.new("color_direct_model");
  endfunction

  function void expect_value(string what, longint seen, longint expected);
    if (seen != expected)
      afl_log::error(name, $sformatf("%s: model gives 0x%0h, expected 0x%0h", what, seen, expected
                     ));
  endfunction

  task check_direct_pq();
    bit [31:0] half_scale = 32'h8000_0000;
    bit [31:0] full_scale = 32'hFFFF_FFFF;
    expect_value("PQ direct 1.0", afl_ref_color::direct_pq(32'h3F80_0000, half_scale, 1'b0),
                 64'h80_0000);
    expect_value("PQ direct at the end", afl_ref_color::direct_pq(32'h4000_0000, half_scale, 1'b0),
                 64'h100_0000);
    expect_value("PQ direct below the end", afl_ref_color::direct_pq(32'h3FFF_FFFF, half_scale, 1'b0
                 ), 64'hFF_FFFF);
    expect_value("PQ direct largest U", afl_ref_color::direct_pq(32'h3F80_0000, full_scale, 1'b0),
                 64'hFF_FFFF);
    expect_value("PQ direct U past 2^32", afl_ref_color::direct_pq(32'h3F80_0001, full_scale, 1'b0),
                 64'h100_0000);
    expect_value("PQ direct mirrored", afl_ref_color::direct_pq(32'hBF80_0000, half_scale, 1'b1),
                 -64'sh80_0000);
    expect_value("PQ direct negative, no mirror", afl_ref_color::direct_pq(
                 32'hBF80_0000, half_scale, 1'b0), 0);
    expect_value("PQ direct -Inf mirrored", afl_ref_color::direct_pq(32'hFF80_0000, half_scale, 1'b1
                 ), -64'sh100_0000);
    expect_value("PQ direct +Inf", afl_ref_color::direct_pq(32'h7F80_0000, half_scale, 1'b0),
                 64'h100_0000);
    expect_value("PQ direct NaN", afl_ref_color::direct_pq(32'hFFC0_0000, half_scale, 1'b1), 0);
    expect_value("PQ direct U below 256", afl_ref_color::direct_pq(32'h3080_0000, half_scale, 1'b0),
                 0);
    expect_value("PQ direct floor of U / 256", afl_ref_color::direct_pq(
                 32'h3F80_0000, 32'h9E37_79B9, 1'b0), 64'h9E_3779);
  endtask

  task check_direct_inverse();
    expect_value("inverse direct 2^24 x 1.0", afl_ref_color::direct_inverse_pq(
                 64'h100_0000, 16'h3C00, 1'b0), 32'h3F80_0000);
    expect_value("inverse direct mirrored", afl_ref_color::direct_inverse_pq(
                 -64'sh100_0000, 16'h3C00, 1'b1), 32'hBF80_0000);
    expect_value("inverse direct negative, no mirror", afl_ref_color::direct_inverse_pq(
                 -64'sh100_0000, 16'h3C00, 1'b0), 32'h0000_0000);
    expect_value("inverse direct 3 x 0x3555", afl_ref_color::direct_inverse_pq(3, 16'h3555, 1'b0),
                 32'h337F_F000);
    expect_value("inverse direct FP32 rounding", afl_ref_color::direct_inverse_pq(
                 64'h7FF_FFFF, 16'h3C01, 1'b0), 32'h4100_2000);
    expect_value("inverse direct 0x123457 x 0x5A3B", afl_ref_color::direct_inverse_pq(
                 64'h12_3457, 16'h5A3B, 1'b0), 32'h4162_D834);
    expect_value("inverse direct negative subnormal scale", afl_ref_color::direct_inverse_pq(
                 64'h100_0000, 16'h8001, 1'b0), 32'hB380_0000);
    expect_value("inverse direct -0 scale mirrored", afl_ref_color::direct_inverse_pq(
                 -7, 16'h8000, 1'b1), 32'h8000_0000);
    expect_value("inverse direct NaN scale mirrored", afl_ref_color::direct_inverse_pq(
                 -5, 16'h7E01, 1'b1), 32'hFFC0_2000);
    expect_value("inverse direct -Inf scale", afl_ref_color::direct_inverse_pq(7, 16'hFC00, 1'b0),
                 32'hFF80_0000);
    expect_value("inverse direct Inf scale at 0", afl_ref_color::direct_inverse_pq(0, 16'h7C00, 1'b0
                 ), 32'h7F80_0000);
  endtask

  // LMS to RGB threshold of 8 (2^-10), through an identity matrix from an FP16 source
  task check_threshold();
    afl_ref_color color = new();
    afl_slot_cfg slot = new();
    afl_codes_t codes;
    afl_rgba_t pixel;
    slot.format = FMT_RGBA16F;
    slot.color.bitp_csc1_en = 1'b1;
    slot.color.bitp_noise_threshold = 6'd8;
    codes = '{32'h13FF, 32'h1400, 32'h93FF, 32'h3C00};
    color.in_color(slot, codes, pixel);
    expect_value("threshold below", pixel[0], 16'h0000);
    expect_value("threshold at", pixel[1], 16'h1400);
    expect_value("threshold negative below", pixel[2], 16'h0000);
    codes = '{32'h9400, 32'h0000, 32'h8001, 32'h3C00};
    slot.color.bitp_csc1[10] = 32768;
    color.in_color(slot, codes, pixel);
    expect_value("threshold negative at", pixel[0], 16'h9400);
    expect_value("threshold -0", pixel[2], 16'h0000);
    slot.color.bitp_noise_threshold = 6'd0;
    color.in_color(slot, codes, pixel);
    expect_value("threshold 0 keeps -0", pixel[2], 16'h8000);

    // an infinity meets the zero coefficients, so every row is NaN and stays NaN
    slot.color.bitp_noise_threshold = 6'd63;
    codes = '{32'h7C00, 32'h0000, 32'h0000, 32'h3C00};
    color.in_color(slot, codes, pixel);
    expect_value("threshold NaN", pixel[1], 16'h7E00);
  endtask

  // OutGInputU16 on a 16-bit YUV output and on ARGB8, then the clamp on codes
  task check_input_u16();
    afl_ref_model model = new();
    afl_job job = new_job("u16");
    afl_rgba_t pixel = '{16'h1234, 16'hFFFF, 16'h7E00, 16'h3C00};
    bit [7:0] bytes[8];
    bit [7:0] lanes;
    job.out_format = afl_yuv_format::code(16, 1'b1, YUV_444);
    job.round_mode = 2'd2;
    job.color.input_u16 = 1'b1;
    model.color.start_job(job);
    model.color.out_pixel(model, job, pixel, bytes, lanes);
    expect_value("U16 V", model.yuv_codes[0], 16'h1234);
    expect_value("U16 Y", model.yuv_codes[1], 16'hFFFF);
    expect_value("U16 U", model.yuv_codes[2], 16'h7E00);
    job.out_format = FMT_A8R8G8B8;
    job.round_mode = 2'd0;
    model.color.out_pixel(model, job, pixel, bytes, lanes);
    expect_value("U16 ARGB8 R", bytes[2], 8'h12);
    expect_value("U16 ARGB8 B", bytes[0], 8'h7D);
    expect_value("U16 ARGB8 alpha", bytes[3], 8'hFF);
    job.color.clamp_en  = 1'b1;
    job.color.clamp_min = '{16'h2000, 16'h0000, 16'h0000};
    job.color.clamp_max = '{16'hFFFF, 16'h8000, 16'h7000};
    model.color.out_pixel(model, job, pixel, bytes, lanes);
    expect_value("U16 clamp min", bytes[2], 8'h1F);
    expect_value("U16 clamp max", bytes[1], 8'h7F);
    job.out_format = FMT_RGBA16F;
    job.color.clamp_en = 1'b0;
    model.color.out_pixel(model, job, pixel, bytes, lanes);
    expect_value("U16 on FP16 RGBA", {bytes[1], bytes[0]}, 16'h1234);
  endtask

  // NaN narrowing, and OETF codes saturated before OCSC1
  task check_narrow_and_oetf();
    afl_ref_model model = new();
    afl_job job = new_job("oetf");
    afl_rgba_t pixel = '{16'hBC00, 16'h3C00, 16'h0000, 16'h3C00};
    bit [7:0] bytes[8];
    bit [7:0] lanes;
    expect_value("narrow quiet NaN", afl_ref_color::narrow(32'h7FC0_0000), 16'h7E00);
    expect_value("narrow signalling NaN", afl_ref_color::narrow(32'hFF80_2000), 16'hFC01);
    expect_value("narrow NaN of low payload", afl_ref_color::narrow(32'h7F80_1FFF), 16'h7E00);
    expect_value("narrow NaN payload", afl_ref_color::narrow(32'hFFD5_4000), 16'hFEAA);
    job.out_format = afl_yuv_format::code(16, 1'b1, YUV_444);
    job.color.oetf_en = 1'b1;
    job.color.oetf_mirror = 1'b1;
    job.color.oetf_fp_norm = 32'h8000_0000;
    job.color.ocsc1_en = 1'b1;
    job.color.ocsc1[3] = 1000;
    job.color.source = OUTHUB_OCSC1;
    foreach (job.color.oetf.value[c, i]) job.color.oetf.value[c][i] = 16'h8000;
    model.color.start_job(job);
    model.color.out_pixel(model, job, pixel, bytes, lanes);
    expect_value("mirrored OETF code saturated", model.yuv_codes[0], 1000);
    expect_value("OETF code", model.yuv_codes[1], 16'h8000);
  endtask

  virtual task run();
    check_direct_pq();
    check_direct_inverse();
    check_threshold();
    check_input_u16();
    check_narrow_and_oetf();
  endtask
endclass

// ----------------------------------------------------------------------
// Random jobs as color_random, with the direct selections, noise thresholds and U0.16 input

class afl_color_direct_random_test extends afl_color_random_test;
  function new();
    super.new();
    name = "color_direct_random";
  endfunction

  virtual task run();
    void'($value$plusargs("color_jobs=%d", jobs));
    for (int unsigned i = 0; i < jobs; i++) begin
      afl_job job = random_job($sformatf("direct random %0d", i));
      foreach (job.slots[s])
      if (job.slots[s].enable) begin
        afl_color_stim::random_slot(job, s);
        afl_direct_stim::random_direct(job.slots[s].color);
      end
      afl_color_stim::random_output(job);
      job.color.input_u16 = $urandom_range(1, 0);
      if (job.color.input_u16 && job.out_format != FMT_RGBA16F) begin
        afl_direct_stim::code_background(job);
        afl_direct_stim::code_clamps(job.color);
      end
      env.mem.snapshot(sb.image.expected);
      prepare(job);
      print_color(job);
      print_direct(job);
      ring(job);
      finish_color_job(job);
    end
  endtask

  function void print_direct(afl_job job);
    afl_log::info(name, $sformatf(
                  "%s: OutGInputU16 %0d, background %04h %04h %04h",
                  job.name,
                  job.color.input_u16,
                  job.background_r,
                  job.background_g,
                  job.background_b
                  ));
    foreach (job.slots[s]) begin
      afl_slot_color color = job.slots[s].color;
      if (!job.slots[s].enable) continue;
      afl_log::info(name, $sformatf(
                    "slot %0d: transfer %0d/%0d, mirror %0d/%0d, norm %08h, scale %04h, threshold %0d",
                    s,
                    color.fitp_tfsel,
                    color.bitp_tfsel,
                    color.fitp_mirror,
                    color.bitp_mirror,
                    color.fitp_fp_norm,
                    color.bitp_fp_scale,
                    color.bitp_noise_threshold
                    ));
    end
  endfunction
endclass

// ----------------------------------------------------------------------
// Direct PQ and inverse PQ on chosen FP16 values: the end of the light range, negative values
// with and without mirroring, Inf and NaN, P values past 2^24, and every kind of scale

class afl_color_direct_corners_test extends afl_color_direct_test;
  localparam int unsigned WIDTH = 48;
  localparam int unsigned HEIGHT = 12;

  function new();
    super.new("color_direct_corners");
  endfunction

  // Light values around the end of F = 2^31 (2.0) and F = 2^32 - 1 (1.0), and the specials
  static function void light_values(ref bit [15:0] values[$]);
    values = {
      16'h0000,
      16'h8000,
      16'h0001,
      16'h03FF,
      16'h1C00,
      16'h3800,
      16'h3C00,
      16'h3C01,
      16'h3FFF,
      16'h4000,
      16'h4001,
      16'h4200,
      16'h7BFF,
      16'h7C00,
      16'hBC00,
      16'hBC01,
      16'hC000,
      16'hFBFF,
      16'hFC00,
      16'h7E00,
      16'hFE01,
      16'h7C01,
      16'h2E66,
      16'hB266
    };
  endfunction

  // Channel values close together, so that the LMS to RGB differences show the low bits of p
  static function void close_values(ref bit [15:0] values[$]);
    values.delete();
    for (int i = 0; i < 23; i++) values.push_back(16'(16'h3A00 + 3 * i + $urandom_range(2, 0)));
  endfunction

  function afl_job direct_job(string job_name, bit mirror, bit [31:0] norm, bit [15:0] scale);
    afl_job job = new_job(job_name);
    afl_slot_color color;
    job.make_copy(WIDTH, HEIGHT, FMT_RGBA16F);
    job.out_format = FMT_RGBA16F;
    job.out_fp16_mode = 2'd0;
    job.slots[0].fp16_mode = 2'd0;
    color = job.slots[0].color;
    color.fitp_lut_en = 1'b1;
    color.fitp_tfsel = 2'd2;
    color.fitp_mirror = mirror;
    color.fitp_fp_norm = norm;
    color.fitp_interp = $urandom_range(1, 0);
    color.bitp_lut_en = 1'b1;
    color.bitp_tfsel = 2'd2;
    color.bitp_mirror = mirror;
    color.bitp_fp_scale = scale;
    color.bitp_interp = $urandom_range(1, 0);

    // curves in place but unused, so that a lookup shows as a wrong value
    afl_color_stim::random_curve(job.color.fitp, 1'b0, 1'b1);
    afl_color_stim::random_curve(job.color.bitp, 1'b1, 1'b0, 4.0);
    return job;
  endfunction

  task run_direct(afl_job job, bit [15:0] values[$]);
    take_memory();
    prepare(job);
    afl_direct_stim::fill_half_source(job, sb.image, values, WIDTH, HEIGHT);
    ring(job);
    finish_color_job(job);
  endtask

  virtual task run();
    bit [15:0] values[$];
    bit [15:0] close[$];
    bit [15:0] scales[10] = '{
        16'h7C00,
        16'hFC00,
        16'h7E01,
        16'hFD55,
        16'h0000,
        16'h8000,
        16'h0001,
        16'h7BFF,
        16'hB555,
        16'h3C01
    };
    afl_job job;
    light_values(values);

    // both ends of the light address with S = 1.0, mirroring on and off
    for (int unsigned mirror = 0; mirror < 2; mirror++) begin
      run_direct(direct_job(
                 $sformatf("end at 2.0, mirror %0d", mirror), 1'(mirror), 32'h8000_0000, 16'h3C00),
                 values);
      run_direct(direct_job(
                 $sformatf("end at 1.0, mirror %0d", mirror), 1'(mirror), 32'hFFFF_FFFF, 16'h3C00),
                 values);
    end

    // P values scaled past 2^24 and moved below zero by the ICtCp to L'M'S' matrix
    for (int unsigned mirror = 0; mirror < 2; mirror++) begin
      job = direct_job($sformatf("P past the end, mirror %0d", mirror), 1'(mirror), 32'h8000_0000,
                       16'h3A00);
      job.slots[0].color.bitp_csc0_en = 1'b1;
      afl_slot_color::set_identity(job.slots[0].color.bitp_csc0);
      job.slots[0].color.bitp_csc0[0]  = 7 * 65536;
      job.slots[0].color.bitp_csc0[5]  = -3 * 65536;
      job.slots[0].color.bitp_csc0[11] = -256 * 65536;
      run_direct(job, values);
    end

    // every kind of scale, through LMS to RGB or straight to the output rounding
    foreach (scales[i]) begin
      job = direct_job($sformatf("scale %04h", scales[i]), 1'(i % 2), 32'h8000_0000, scales[i]);
      job.slots[0].color.bitp_csc1_en = i % 3 != 0;
      job.slots[0].fp16_mode = 2'(i % 3);
      run_direct(job, values);
    end

    // differences of close channels, odd norms and scales with many significant bits
    for (int unsigned i = 0; i < 4; i++) begin
      afl_slot_color color;
      close_values(close);
      job = direct_job(
          $sformatf(
              "differences %0d", i
          ),
          1'(i % 2),
          32'($urandom()) | 32'h8000_0001,
          16'($urandom_range(
              16'h4BFF, 16'h3C01))
      );
      color = job.slots[0].color;
      color.bitp_csc1_en = 1'b1;
      color.bitp_csc1 = '{65536, -65536, 0, 0, 0, 65536, -65536, 0, -65536, 0, 65536, 0};
      run_direct(job, close);
    end

    // one side direct, the other through its curve
    for (int unsigned side = 0; side < 2; side++) begin
      job = direct_job(
          side ? "inverse PQ direct, PQ curve" : "PQ direct, inverse PQ curve",
          1'b1,
          32'h8000_0000,
          16'h4400
      );
      if (side) job.slots[0].color.fitp_tfsel = 2'($urandom_range(1, 0));
      else job.slots[0].color.bitp_tfsel = 2'($urandom_range(1, 0));
      run_direct(job, values);
    end

    // an ARGB8 output through the whole chain
    job = direct_job("direct to ARGB8", 1'b1, 32'h8000_0000, 16'h4000);
    job.out_format = FMT_A8R8G8B8;
    job.slots[0].color.bitp_csc1_en = 1'b1;
    run_direct(job, values);
  endtask
endclass

// ----------------------------------------------------------------------
// A mirrored OETF saturates its negative codes to 0 before OCSC1, whose offsets then show it

class afl_color_oetf_mirror_test extends afl_color_direct_test;
  localparam int unsigned WIDTH = 48;
  localparam int unsigned HEIGHT = 12;

  function new();
    super.new("color_oetf_mirror");
  endfunction

  function afl_job mirror_job(string job_name, bit mirror, bit [9:0] out_format);
    afl_job job = new_job(job_name);
    afl_out_color color = job.color;
    job.make_copy(WIDTH, HEIGHT, FMT_RGBA16F);
    job.out_format = out_format;
    job.round_mode = 2'($urandom_range(2, 0));
    color.oetf_en = 1'b1;
    color.oetf_mirror = mirror;
    color.oetf_interp = $urandom_range(1, 0);
    color.oetf_fp_norm = $urandom_range(1, 0) ? 32'h8000_0000 : afl_color_stim::random_norm();
    afl_color_stim::random_curve(color.oetf, 1'b0, 1'b1);
    color.ocsc1_en = 1'b1;
    color.source   = OUTHUB_OCSC1;
    afl_color_stim::random_matrix(color.ocsc1, 1'b1);
    for (int i = 3; i < 12; i += 4) color.ocsc1[i] = $urandom_range(20000, 0);
    return job;
  endfunction

  virtual task run();
    bit [15:0] values[$];
    afl_color_direct_corners_test::light_values(values);
    for (int unsigned mirror = 0; mirror < 2; mirror++) begin
      bit [9:0] formats[2] = '{FMT_A2R10G10B10, FMT_A8R8G8B8};
      foreach (formats[f]) begin
        afl_job job = mirror_job(
            $sformatf(
                "OETF mirror %0d, OCSC1, format %0d", mirror, formats[f]
            ),
            1'(mirror),
            formats[f]
        );
        take_memory();
        prepare(job);
        afl_direct_stim::fill_half_source(job, sb.image, values, WIDTH, HEIGHT);
        ring(job);
        finish_color_job(job);
      end
    end
  endtask
endclass

// ----------------------------------------------------------------------
// BitpCsc1NoiseThreshold: LMS to RGB results just below, at and just above T 2^-13

class afl_color_noise_threshold_test extends afl_color_direct_test;
  localparam int unsigned WIDTH = 40;
  localparam int unsigned HEIGHT = 10;

  function new();
    super.new("color_noise_threshold");
  endfunction

  // The threshold and one step either side, each of either sign, then rarer specials (an infinity
  // makes the whole pixel NaN through the zero coefficients)
  static function void threshold_values(bit [5:0] threshold, ref bit [15:0] values[$]);
    bit [15:0] at = afl_color_math::to_half(real'(threshold) * $pow(2.0, -13));
    bit [15:0] below = 16'(at - 1);
    bit [15:0] above = 16'(at + 1);
    values = {
      at,
      below,
      above,
      at | 16'h8000,
      below | 16'h8000,
      above | 16'h8000,
      at,
      below,
      above,
      16'h0000,
      16'h8000,
      16'h0001,
      16'h8001,
      16'h3C00,
      16'hB800,
      at | 16'h8000,
      below | 16'h8000,
      16'h7C00,
      16'hFC00,
      16'h7E00
    };
  endfunction

  function afl_job threshold_job(string job_name, bit [5:0] threshold, bit [1:0] mode);
    afl_job job = new_job(job_name);
    afl_slot_color color;
    job.make_copy(WIDTH, HEIGHT, FMT_RGBA16F);
    job.out_format = FMT_RGBA16F;
    job.out_fp16_mode = 2'd0;
    job.slots[0].fp16_mode = mode;
    color = job.slots[0].color;
    color.bitp_csc1_en = 1'b1;
    color.bitp_noise_threshold = threshold;

    // R as it is, G with a small offset, B halved (a negative subnormal then rounds to -0)
    afl_slot_color::set_identity(color.bitp_csc1);
    color.bitp_csc1[7]  = $urandom_range(16, 0) - 8;
    color.bitp_csc1[10] = 32768;
    return job;
  endfunction

  virtual task run();
    bit [5:0] thresholds[6] = '{6'd1, 6'd2, 6'd8, 6'd63, 6'($urandom_range(62, 3)), 6'd0};
    foreach (thresholds[i]) begin
      bit [15:0] values[$];
      afl_job job = threshold_job(
          $sformatf("threshold %0d", thresholds[i]), thresholds[i], 2'(i % 3)
      );
      threshold_values(thresholds[i] == 0 ? 6'd8 : thresholds[i], values);
      take_memory();
      prepare(job);
      afl_direct_stim::fill_half_source(job, sb.image, values, WIDTH, HEIGHT);
      ring(job);
      finish_color_job(job);
    end

    // behind the direct inverse PQ, whose small results land near the threshold
    for (int unsigned mirror = 0; mirror < 2; mirror++) begin
      bit [15:0] values[$];
      afl_job job = threshold_job(
          $sformatf("threshold behind the inverse PQ, mirror %0d", mirror), 6'd40, 2'd0
      );
      afl_slot_color color = job.slots[0].color;
      color.fitp_lut_en = 1'b1;
      color.fitp_tfsel = 2'd2;
      color.fitp_mirror = 1'(mirror);
      color.fitp_fp_norm = 32'h8000_0000;
      color.bitp_lut_en = 1'b1;
      color.bitp_tfsel = 2'd2;
      color.bitp_mirror = 1'(mirror);
      color.bitp_fp_scale = 16'h3C00;
      threshold_values(6'd40, values);
      foreach (values[v])
      if (!afl_fp16::is_nan(values[v]) && !afl_fp16::is_inf(values[v]))
        values[v] = afl_color_math::to_half(2.0 * afl_color_math::from_half(values[v]));
      take_memory();
      prepare(job);
      afl_direct_stim::fill_half_source(job, sb.image, values, WIDTH, HEIGHT);
      ring(job);
      finish_color_job(job);
    end
  endtask
endclass

// ----------------------------------------------------------------------
// OutGInputU16: FP16 values at the formatter taken as U0.16 codes on every fixed-point family

class afl_color_out_u16_test extends afl_out_test;
  function new();
    super.new("color_out_u16");
  endfunction

  // Background pixels of a 16-bit 4:4:4 output must hold the background codes themselves
  function void check_background(afl_job job);
    int unsigned errors = 0;
    for (int unsigned y = 0; y < job.out_height; y++)
    for (int unsigned x = 0; x < job.out_width; x++) begin
      int unsigned column;
      int unsigned row;
      bit [15:0] seen[3];
      bit [15:0] expected[3] = '{job.background_r, job.background_g, job.background_b};
      bit covered = 1'b0;
      foreach (job.slots[s])
      if (job.slots[s].enable && afl_ref_model::inside_rect(
              x,
              y,
              job.slots[s].dst_left,
              job.slots[s].dst_top,
              job.slots[s].dst_right,
              job.slots[s].dst_bottom
          ))
        covered = 1'b1;
      if (covered) continue;
      afl_out_layout::to_memory(job, x, y, column, row);
      seen[1] = read16(afl_out_layout::sample_address(job, 0, column, row));
      if (afl_yuv_format::planar(job.out_format)) begin
        seen[2] = read16(afl_out_layout::sample_address(job, 1, column, row));
        seen[0] = read16(afl_out_layout::sample_address(job, 2, column, row));
      end else begin
        seen[2] = read16(afl_out_layout::sample_address(job, 1, column, row));
        seen[0] = read16(afl_addr_t'(afl_out_layout::sample_address(job, 1, column, row) + 2));
      end
      if (seen != expected && errors++ < 4)
        afl_log::error(name, $sformatf(
                       "%s: background pixel (%0d, %0d) holds V %04h Y %04h U %04h, programmed %04h %04h %04h",
                       job.name,
                       x,
                       y,
                       seen[0],
                       seen[1],
                       seen[2],
                       expected[0],
                       expected[1],
                       expected[2]
                       ));
    end
  endfunction

  function bit [15:0] read16(afl_addr_t address);
    return {env.mem.peek(afl_addr_t'(address + 1)), env.mem.peek(address)};
  endfunction

  // Random output stages that leave FP16 at the formatter, or now and then an OETF code
  function void u16_output(afl_job job, bit allow_oetf);
    afl_out_color color = job.color;
    color.input_u16 = 1'b1;
    color.ocsc0_en  = $urandom_range(3, 0) == 0;
    afl_color_stim::random_matrix(color.ocsc0, 1'b0);
    color.clamp_en = $urandom_range(1, 0);
    if (job.out_format == FMT_RGBA16F) begin
      for (int c = 0; c < 3; c++) begin
        color.clamp_min[c] = 16'($urandom_range(16'h3800, 0));
        color.clamp_max[c] = 16'($urandom_range(16'h3E00, 16'h3000));
      end
      return;
    end
    afl_direct_stim::code_background(job);
    afl_direct_stim::code_clamps(color);
    if (allow_oetf && $urandom_range(4, 0) == 0) begin
      color.oetf_en = 1'b1;
      color.source = OUTHUB_OETF;
      color.oetf_fp_norm = afl_color_stim::random_norm();
      afl_color_stim::random_curve(color.oetf, 1'b0, 1'b1);
    end
  endfunction

  virtual task run();
    bit [9:0] formats[$] = {
      FMT_A8B8G8R8, FMT_A8R8G8B8, FMT_B8G8R8A8, FMT_R8G8B8A8, FMT_A2R10G10B10, FMT_RGBA16F
    };
    int unsigned depths[4] = '{8, 10, 12, 16};
    foreach (depths[d])
      formats.push_back(afl_yuv_format::code(depths[d], 1'($urandom()), $urandom_range(2, 0)));

    foreach (formats[i]) begin
      afl_job job = random_output_job(format_name(formats[i]), formats[i], 40, 20);
      u16_output(job, 1'b1);
      run_output_job(job);
    end

    // background only around a small layer, exactly the programmed codes on 16 bits
    for (int unsigned planar = 0; planar < 2; planar++) begin
      bit [9:0] format = afl_yuv_format::code(16, 1'(planar), YUV_444);
      afl_job job = new_job($sformatf("background codes, %s", format_name(format)));
      set_output(job, format, 24, 10, 1'($urandom()), 1'($urandom()), 1'($urandom()));
      job.make_layer(0, FMT_A8R8G8B8, 8, 4, 0, 0, 3, 2, 4, 3);
      job.source_over(0);
      job.alpha_fill_slot = 4'd0;
      u16_output(job, 1'b0);
      job.color.ocsc0_en = 1'b0;
      job.color.clamp_en = 1'b0;
      run_output_job(job);
      check_background(job);
    end
  endtask
endclass

// ----------------------------------------------------------------------
// The configuration check takes transfer selection 2 and still refuses 3

class afl_color_direct_config_test extends afl_color_direct_test;
  function new();
    super.new("color_direct_config");
  endfunction

  // Slot 0 with the PQ chain; more 1:1 layers with the PQ and inverse PQ stages on
  function afl_job chain_job(string job_name, int unsigned layers);
    afl_job job = new_job(job_name);
    job.make_copy(32, 8, FMT_A2R10G10B10);
    afl_color_stim::pq_chain(job, 0);
    for (int unsigned s = 1; s < layers; s++) begin
      afl_slot_color color;
      job.make_layer(s, FMT_A8R8G8B8, 16, 8, 0, 0, 2 * s, 0, 16, 8);
      job.source_over(s);
      color = job.slots[s].color;
      color.fitp_lut_en = 1'b1;
      color.bitp_lut_en = 1'b1;
      color.fitp_fp_norm = 32'h8000_0000;
      color.bitp_fp_scale = afl_direct_stim::random_scale();
    end
    return job;
  endfunction

  virtual task run();
    afl_job job;
    int unsigned slot;

    // selection 2 in every slot of the build, then on one side only
    job = chain_job("direct in every slot", num_slots);
    foreach (job.slots[s])
      if (job.slots[s].enable) begin
        job.slots[s].color.fitp_tfsel = 2'd2;
        job.slots[s].color.bitp_tfsel = 2'd2;
      end
    run_fresh_job(job);
    job = chain_job("PQ direct only", 2);
    job.slots[1].color.fitp_tfsel = 2'd2;
    run_fresh_job(job);
    job = chain_job("inverse PQ direct only", 2);
    job.slots[0].color.bitp_tfsel = 2'd2;
    run_fresh_job(job);

    // selection 3 on either side of a random slot
    for (int unsigned side = 0; side < 2; side++) begin
      slot = $urandom_range(num_slots - 1, 1);
      job = chain_job($sformatf("%s selection 3 in slot %0d", side ? "inverse PQ" : "PQ", slot),
                      num_slots);
      job.slots[0].color.fitp_tfsel = 2'd2;
      if (side) job.slots[slot].color.bitp_tfsel = 2'd3;
      else job.slots[slot].color.fitp_tfsel = 2'd3;
      take_memory();
      run_config_error(job, ERR_RESERVED_ENUM, 1'b1, 3'(slot));
      take_memory();
      run_small_job($sformatf("after selection 3 in slot %0d", slot));
    end

    // the chain rule still holds for a direct PQ stage
    job = chain_job("PQ direct without the inverse PQ", 2);
    job.slots[1].color.fitp_tfsel = 2'd2;
    job.slots[1].color.bitp_lut_en = 1'b0;
    take_memory();
    run_config_error(job, ERR_COLOR_CHAIN, 1'b1, 3'd1);
    take_memory();
    run_small_job("after the chain error");
  endtask
endclass

// ----------------------------------------------------------------------
// The PQ curves are fetched while every slot takes the direct selection: a read error on either
// ends the job in TABLE_BUS

class afl_color_direct_tables_test extends afl_color_direct_test;
  function new();
    super.new("color_direct_tables");
  endfunction

  function afl_job all_direct_job(string job_name);
    afl_job job = new_job(job_name);
    job.make_copy(32, 8, FMT_A8R8G8B8);
    for (int unsigned s = 1; s < 3; s++) begin
      job.make_layer(s, FMT_A8R8G8B8, 16, 8, 0, 0, 4 * s, 0, 16, 8);
      job.source_over(s);
    end
    foreach (job.slots[s])
    if (job.slots[s].enable) begin
      afl_slot_color color = job.slots[s].color;
      color.fitp_lut_en = 1'b1;
      color.bitp_lut_en = 1'b1;
      color.fitp_tfsel = 2'd2;
      color.bitp_tfsel = 2'd2;
      color.fitp_mirror = $urandom_range(1, 0);
      color.bitp_mirror = $urandom_range(1, 0);
      color.fitp_fp_norm = afl_color_stim::random_norm();
      color.bitp_fp_scale = afl_direct_stim::random_scale();
    end
    afl_color_stim::random_curve(job.color.fitp, 1'b0, 1'b1);
    afl_color_stim::random_curve(job.color.bitp, 1'b1, 1'b0, 4.0);
    return job;
  endfunction

  virtual task run();
    for (int unsigned inverse = 0; inverse < 2; inverse++) begin
      afl_job   job = all_direct_job(inverse ? "inverse PQ curve error" : "PQ curve error");
      afl_curve curve = inverse ? job.color.bitp : job.color.fitp;
      take_memory();
      job.place(heap);
      job.load(sb.image);
      job.add_descriptor_guard(env.mem);
      afl_color_tables::add_guards(job, env.mem);
      job.print();
      env.mem.add_rd_error({curve.name, " curve end"},
                           afl_addr_t'(curve.addr + curve.bytes() - 1024), 1024, AFL_RESP_DECERR);
      ring(job);
      check_report(job, END_BUS, ERR_TABLE_BUS, 1'b0, 3'd0);
      env.mem.wait_idle(20000);
      sb.check(job.name);
      check_irq(IRQ_ERROR);
      env.mem.clear_errors();
      run_fresh_job(all_direct_job(inverse ? "after the inverse PQ error" : "after the PQ error"));
    end
  endtask
endclass

// ----------------------------------------------------------------------
// NaN curve entries keep their sign and payload through the FP16 rounding, and FP16 sources pass

class afl_color_nan_payload_test extends afl_color_direct_test;
  function new();
    super.new("color_nan_payload");
  endfunction

  // NaN of either sign with a payload that has the quiet bit or not
  static function bit [15:0] random_nan();
    bit [9:0] payload = 10'($urandom_range(1023, 1));
    return {1'($urandom()), 5'h1F, payload};
  endfunction

  // Every few entries a NaN, an infinity now and then, finite values between them
  static function void nan_curve(afl_curve curve);
    afl_color_stim::random_curve(curve, 1'b1, 1'b0, 2.0);
    foreach (curve.value[c, i]) begin
      if ($urandom_range(3, 0) == 0) curve.value[c][i] = random_nan();
      else if ($urandom_range(15, 0) == 0) curve.value[c][i] = {1'($urandom()), 15'h7C00};
    end
  endfunction

  function afl_job nan_job(string job_name, bit [9:0] source);
    afl_job job = new_job(job_name);
    job.make_copy(64, 16, source);
    job.out_format = FMT_RGBA16F;
    job.out_fp16_mode = 2'd0;
    job.slots[0].fp16_mode = 2'd0;
    return job;
  endfunction

  virtual task run();
    afl_job job;
    bit [15:0] values[$];

    // EOTF entries straight to the output rounding, with and without mirroring
    for (int unsigned mirror = 0; mirror < 2; mirror++) begin
      job = nan_job($sformatf("EOTF NaN entries, mirror %0d", mirror), FMT_A2R10G10B10);
      job.slots[0].color.eotf_en = 1'b1;
      job.slots[0].color.eotf_mirror = 1'(mirror);
      job.slots[0].color.eotf_interp = $urandom_range(1, 0);
      job.slots[0].color.fmt_mat_en = 1'(mirror);
      for (int i = 3; i < 12; i += 4) job.slots[0].color.fmt_mat[i] = -20000;
      nan_curve(job.slots[0].color.eotf);
      run_fresh_job(job);
    end

    // inverse PQ entries behind the direct PQ and behind the PQ curve
    for (int unsigned direct = 0; direct < 2; direct++) begin
      job = nan_job($sformatf("inverse PQ NaN entries, PQ selection %0d", direct ? 2 : 0),
                    FMT_A8R8G8B8);
      job.slots[0].color.fitp_lut_en = 1'b1;
      job.slots[0].color.fitp_tfsel = direct ? 2'd2 : 2'd0;
      job.slots[0].color.fitp_mirror = 1'b1;
      job.slots[0].color.fitp_fp_norm = 32'h8000_0000;
      job.slots[0].color.bitp_lut_en = 1'b1;
      job.slots[0].color.bitp_mirror = 1'b1;
      job.slots[0].color.bitp_interp = $urandom_range(1, 0);
      job.slots[0].color.bitp_csc0_en = 1'b1;
      afl_slot_color::set_identity(job.slots[0].color.bitp_csc0);
      for (int i = 3; i < 12; i += 4) job.slots[0].color.bitp_csc0[i] = -128 * 65536;
      afl_color_stim::random_curve(job.color.fitp, 1'b0, 1'b1);
      nan_curve(job.color.bitp);
      run_fresh_job(job);
    end

    // FP16 source NaNs through no stage at all
    for (int i = 0; i < 31; i++) values.push_back(i % 2 ? random_nan() : job.random_half());
    job = nan_job("FP16 source NaNs", FMT_RGBA16F);
    take_memory();
    prepare(job);
    afl_direct_stim::fill_half_source(job, sb.image, values, 64, 16);
    ring(job);
    finish_color_job(job);
  endtask
endclass

// ----------------------------------------------------------------------
// OutGInputU16 beside TNR: the output takes the FP16 bits as codes, the TNR input is unchanged

class afl_color_u16_tnr_test extends afl_tnr_model_test;
  function new();
    super.new("color_u16_tnr");
  endfunction

  virtual function void adjust_job(afl_job job, int unsigned frame);
    job.color.input_u16 = 1'b1;
    job.out_format = frame[0] ? FMT_A2R10G10B10 : FMT_A8B8G8R8;
    job.round_mode = 2'($urandom_range(3, 0));
    job.color.clamp_en = $urandom_range(1, 0);
    afl_direct_stim::code_clamps(job.color);
  endfunction

  virtual task run();
    run_chain("U16 output 64x40", 64, 40, 2, 1'b0);
    run_chain("U16 output 64x40 FP16", 64, 40, 2, 1'b0, FMT_RGBA16F);
  endtask
endclass
