// Scale-mode tests and the helpers that the warp tests share

localparam bit [9:0] SCALE_FORMATS[6] = '{
    FMT_A8R8G8B8,
    FMT_A8B8G8R8,
    FMT_B8G8R8A8,
    FMT_R8G8B8A8,
    FMT_A2R10G10B10,
    FMT_RGBA16F
};

// Job and slot builders shared by the scale and warp tests
virtual class afl_resample_test extends afl_vpp_test;

  function new(string name);
    super.new(name);
    watchdog_cycles = 6000000;
  endfunction

  // Whole-image target; FP16 output keeps the filter results visible to the compare
  function afl_job output_job(string job_name, int unsigned width, int unsigned height,
                              bit [9:0] format = FMT_RGBA16F);
    afl_job job = new_job(job_name);
    job.out_width  = width;
    job.out_height = height;
    job.out_format = format;
    job.set_target(0, 0, width, height);
    job.alpha_fill_mode = FILL_COMPOSITED;
    job.round_mode = 2'($urandom_range(2, 0));
    job.background_r = 16'h3400;
    job.background_g = 16'h2C00;
    job.background_b = 16'h3800;
    job.background_a = 16'h8000;
    job.tag = $urandom();
    return job;
  endfunction

  // PxlgOutputClampMode at random, or the value of +clamp_mode=N for every slot
  function bit pick_clamp();
    int unsigned mode;
    if ($value$plusargs("clamp_mode=%d", mode)) return 1'(mode);
    return 1'($urandom_range(1, 0));
  endfunction

  function bit [9:0] random_source_format(bit allow_half = 1'b1);
    return SCALE_FORMATS[$urandom_range(allow_half?5 : 4, 0)];
  endfunction

  // Step for a source extent over a destination extent, in U14.16
  static function bit [31:0] step_for(longint unsigned source_extent, int unsigned destination);
    longint unsigned step = (source_extent + destination / 2) / destination;
    if (step < 1) step = 1;
    if (step > 32'h4_0000) step = 32'h4_0000;
    return 32'(step);
  endfunction

  // A scale-mode slot over a src_width x src_height source rectangle (U14.16 sizes) that starts at a
  // random fraction inside an image with a margin, so taps past the rectangle clamp to its box
  function void scale_layer(afl_job job, int unsigned index, bit [9:0] format, int unsigned dst_x,
                            int unsigned dst_y, int unsigned dst_width, int unsigned dst_height,
                            longint unsigned src_width, longint unsigned src_height,
                            bit [1:0] length_x, bit [1:0] length_y, bit transpose = 1'b0,
                            bit flip_x = 1'b0, bit flip_y = 1'b0, int unsigned margin = 5);
    afl_slot_cfg slot = job.slots[index];
    int unsigned img_width = int'((src_width + 65535) >> 16) + 2 * margin + 1;
    int unsigned img_height = int'((src_height + 65535) >> 16) + 2 * margin + 1;
    job.make_layer(index, format, img_width, img_height, margin, margin, dst_x, dst_y, dst_width,
                   dst_height);
    slot.src_left = (margin << 16) + $urandom_range(65535, 0);
    slot.src_top  = (margin << 16) + $urandom_range(65535, 0);
    if ($urandom_range(2, 0) == 0) begin
      slot.src_left = margin << 16;
      slot.src_top  = margin << 16;
    end
    slot.src_right = 32'(slot.src_left + src_width);
    slot.src_bottom = 32'(slot.src_top + src_height);
    slot.transpose = transpose;
    slot.flip_x = flip_x;
    slot.flip_y = flip_y;
    slot.step_x = step_for(src_width, transpose ? dst_height : dst_width);
    slot.step_y = step_for(src_height, transpose ? dst_width : dst_height);
    slot.geo_mode = GEO_SCALE;
    slot.filter_mode = FILTER_POLYPHASE;
    slot.filter_bypass = 1'b0;
    slot.filter_length_x = length_x;
    slot.filter_length_y = length_y;
    slot.line_shape = 3'($urandom_range(3, 0));
    slot.luma_wpad = img_width + $urandom_range(8, 0);
    slot.luma_hpad = img_height + $urandom_range(2, 0);
    slot.chroma_wpad = slot.luma_wpad;
    slot.chroma_hpad = slot.luma_hpad;
    slot.geom.pxlg_clamp = pick_clamp();
    slot.geom.set_coefficients(filter_taps(length_x), filter_taps(length_y), $urandom_range(3, 1));
  endfunction

  // Destination extent of a ratio (source over destination) applied to a source extent
  static function int unsigned scaled(int unsigned source, real ratio);
    int unsigned value = int'($rtoi(real'(source) / ratio + 0.5));
    return value < 1 ? 1 : value;
  endfunction

  // ------------------------------------------------------------------
  // FP16 source contents

  // Overwrites an FP16 plane: ordinary values, large and tiny ones, and a few specials
  function void fill_half_plane(afl_slot_cfg slot, int unsigned specials_per_mille = 20);
    for (int unsigned y = 0; y < slot.luma_hpad; y++)
    for (int unsigned x = 0; x < slot.luma_wpad * 4; x++) begin
      afl_addr_t address = afl_addr_t'(slot.plane_addr[0] + y * slot.plane_pitch[0] + 2 * x);
      bit [15:0] value = pick_half(specials_per_mille);
      sb.image.poke(address, value[7:0]);
      sb.image.poke(afl_addr_t'(address + 1), value[15:8]);
    end
  endfunction

  function bit [15:0] pick_half(int unsigned specials_per_mille);
    int unsigned pick = $urandom_range(999, 0);
    bit [15:0] sign = $urandom_range(1, 0) ? 16'h8000 : 16'h0000;
    if (pick < specials_per_mille) begin
      case ($urandom_range(
          3, 0
      ))
        0: return 16'h7C00;
        1: return 16'hFC00;
        2: return 16'h7E00;
        default: return 16'hFD55;
      endcase
    end
    pick = $urandom_range(9, 0);
    case (pick)
      0: return sign | 16'(16'h7800 + $urandom_range(16'h03FF, 0));
      1: return sign | 16'h7BFF;
      2: return sign | 16'($urandom_range(16'h03FF, 1));
      3: return sign | 16'(16'h0400 + $urandom_range(16'h07FF, 0));
      4: return 16'h0000;
      default: return sign | 16'($urandom_range(16'h4400, 16'h2000));
    endcase
  endfunction

  // Prints a 6x5 block of source pixels from (left, top), for reducing a failure
  function void dump_source(afl_slot_cfg slot, int left, int top);
    for (int row = top; row < top + 5; row++)
    for (int column = left; column < left + 6; column++) begin
      afl_addr_t address = afl_addr_t'(slot.plane_addr[0] + row * slot.plane_pitch[0] +
                                       column * format_bytes(
          slot.format
      ));
      string bytes = "";
      for (int b = 0; b < format_bytes(slot.format); b++)
      bytes = {bytes, $sformatf(" %02h", sb.image.read(afl_addr_t'(address + b)))};
      afl_log::info(name, $sformatf("source (%0d, %0d) bytes%s", column, row, bytes));
    end
  endfunction

  // ------------------------------------------------------------------
  // Running

  // After a job that differs from the model, memory is taken as the new expectation, so the
  // next job of the test is judged on its own bytes
  task finish_job(afl_job job, bit [4:0] irq_care = IRQ_EVENTS);
    int unsigned errors = afl_log::error_count;
    super.finish_job(job, irq_care);
    if (afl_log::error_count != errors) resync(job);
  endtask

  function void resync(afl_job job);
    afl_byte_map_t written;
    afl_addr_t address;
    sb.predict(job, written);
    if (written.first(address))
      do sb.image.expected[address] = env.mem.peek(address); while (written.next(address));
  endfunction

  task run_job(afl_job job);
    prepare(job);
    ring(job);
    finish_job(job);
  endtask

  task run_config_error(afl_job job, bit [7:0] code, bit slot_valid, bit [2:0] slot,
                        bit placed = 1'b0);
    int unsigned errors = afl_log::error_count;
    super.run_config_error(job, code, slot_valid, slot, placed);
    if (afl_log::error_count != errors) resync(job);
  endtask

  function void slow_memory();
    env.mem.rd_latency = 200;
    env.mem.rvalid_hold_pct = 25;
    env.mem.arready_stall_pct = 10;
    env.mem.awready_stall_pct = 20;
    env.mem.wready_stall_pct = 20;
  endfunction

  function void fast_memory();
    env.mem.rd_latency = 20;
    env.mem.rvalid_hold_pct = 25;
    env.mem.awready_stall_pct = 10;
    env.mem.wready_stall_pct = 10;
  endfunction

  // Time from doorbell to the completion interrupt, with only DONE unmasked
  task timed_job(afl_job job, string interval, output longint unsigned cycles);
    bit seen;
    env.apb.write_check(REG_IRQ_MASK, 32'h1E);
    ring(job);
    env.perf.start(interval);
    env.wait_irq(report_timeout * 4, seen);
    env.perf.stop(interval);
    if (!seen) afl_log::error(name, {interval, ": no completion interrupt"});
    cycles = env.perf.cycles(interval);
    env.apb.write_check(REG_IRQ_MASK, 32'h0);
    finish_job(job);
  endtask

endclass

// Every tap count up and down, with flips, transpose and both coefficient sources
class afl_scale_taps_test extends afl_resample_test;
  function new();
    super.new("scale_taps");
  endfunction

  virtual task run();
    real   ratios[4] = '{2.0, 4.0, 1.0 / 1.5, 1.0 / 3.0};
    string names [4] = '{"2:1", "4:1", "up 1.5", "up 3"};
    slow_memory();
    for (int unsigned taps = 0; taps < 4; taps++)
      for (int unsigned r = 0; r < 4; r++) begin
        afl_job job = output_job(
            $sformatf(
                "%0d taps %s", filter_taps(2'(taps)), names[r]
            ),
            44,
            26,
            $urandom_range(
                3, 0) == 0 ? FMT_A2R10G10B10 : FMT_RGBA16F
        );
        bit transpose = 1'($urandom_range(1, 0));
        int unsigned dst_width = $urandom_range(40, 20);
        int unsigned dst_height = $urandom_range(24, 10);
        int unsigned across = transpose ? dst_height : dst_width;
        int unsigned down = transpose ? dst_width : dst_height;
        scale_layer(job, 0, random_source_format(1'b0), $urandom_range(3, 0), $urandom_range(2, 0),
                    dst_width, dst_height, longint'($rtoi(real'(across) * ratios[r] * 65536.0)),
                    longint'($rtoi(real'(down) * ratios[$urandom_range(3, 0)] * 65536.0)), 2'(taps),
                    $urandom_range(4, 0) == 0 ? 2'($urandom_range(3, 0)) : 2'(taps), transpose,
                    1'($urandom_range(1, 0)), 1'($urandom_range(1, 0)));
        job.filter.filter_override = 1'($urandom_range(1, 0));
        if ($urandom_range(3, 0) == 0) job.slots[0].src_mask_fill = 1'b1;
        run_job(job);
      end
  endtask
endclass

// Transpose with each combination of the input flips, 5 and 10 taps, a source that is not square
class afl_scale_transpose_test extends afl_resample_test;
  function new();
    super.new("scale_transpose");
  endfunction

  virtual task run();
    for (int unsigned flips = 0; flips < 8; flips++) begin
      afl_job job = output_job(
          $sformatf("transpose %0d flip x %0d flip y %0d", flips[2], flips[0], flips[1]), 40, 30
      );
      bit [1:0] length = flips % 2 ? TAPS_10 : TAPS_5;
      scale_layer(job, 0, random_source_format(1'b0), 2, 1, 36, 22,
                  (flips[2] ? 22 : 36) * 65536 * 3 / 2, (flips[2] ? 36 : 22) * 65536 / 2, length,
                  TAPS_2, flips[2], flips[0], flips[1]);
      scale_layer(job, 1, random_source_format(1'b0), 10, 8, 20, 14, 15 << 16, 19 << 16, TAPS_1,
                  TAPS_5, flips[2], flips[1], flips[0]);
      job.source_over(1);
      job.slots[1].k1 = 16'hC000;
      job.filter.filter_override = 1'(flips[0]);
      run_job(job);
    end
  endtask
endclass

// FP16 sources through every filter: large, tiny and special values under each handling mode
class afl_scale_fp16_test extends afl_resample_test;
  function new();
    super.new("scale_fp16");
  endfunction

  task run_half(string job_name, bit [1:0] length_x, bit [1:0] length_y, real ratio,
                bit [1:0] fp16_mode, bit [1:0] filter_mode = FILTER_POLYPHASE);
    afl_job job = output_job(job_name, 36, 20);
    int unsigned width = 32;
    int unsigned height = 18;
    int unsigned errors;
    scale_layer(job, 0, FMT_RGBA16F, 2, 1, width, height, longint'($rtoi(
                real'(width) * ratio * 65536.0)), longint'($rtoi(real'(height) * ratio * 65536.0)),
                length_x, length_y);
    job.slots[0].fp16_mode = fp16_mode;
    job.slots[0].filter_mode = filter_mode;
    job.out_fp16_mode = 2'd0;
    job.filter.filter_override = 1'($urandom_range(1, 0));
    if (filter_mode == FILTER_CONV) begin
      job.filter.conv = '{
          16'($urandom_range(300, 0)),
          16'($urandom_range(100, 0) - 50),
          16'($urandom_range(60, 0)),
          16'($urandom_range(40, 0) - 20),
          16'($urandom_range(20, 0)),
          16'($urandom_range(10, 0))
      };
      job.filter.log2_coeff_sum = 4'($urandom_range(9, 6));
      job.filter.adjust_factor = 9'($urandom_range(300, 200));
      job.filter.edge_enhance_en = 3'($urandom());
      job.filter.thresh_low = 12'($urandom_range(400, 0));
      job.filter.thresh_high = $urandom_range(1, 0) ? 12'h000 : 12'($urandom_range(4095, 1));
    end
    prepare(job);
    fill_half_plane(job.slots[0], fp16_mode == 2'd0 ? 4 : 20);
    ring(job);
    check_report(job, END_DONE);
    env.mem.wait_idle(10000);
    sb.expect_job(job);
    check_irq(IRQ_DONE);
    env.apb.write_check(REG_WARN, 32'hFFFF_FFFF);
    errors = afl_log::error_count;
    sb.check(job.name);
    if (afl_log::error_count != errors) resync(job);
  endtask

  virtual task run();
    fast_memory();
    for (int unsigned mode = 0; mode < 3; mode++) begin
      run_half($sformatf("fp16 1 tap mode %0d", mode), TAPS_1, TAPS_1, 0.7, 2'(mode));
      run_half($sformatf("fp16 2 taps mode %0d", mode), TAPS_2, TAPS_2, 1.0 / 1.5, 2'(mode));
      run_half($sformatf("fp16 5 taps mode %0d", mode), TAPS_5, TAPS_5, 2.0, 2'(mode));
      run_half($sformatf("fp16 10 taps mode %0d", mode), TAPS_10, TAPS_5, 1.0 / 3.0, 2'(mode));
      run_half($sformatf("fp16 10 taps down mode %0d", mode), TAPS_10, TAPS_10, 3.7, 2'(mode));
      run_half($sformatf("fp16 convolution mode %0d", mode), TAPS_5, TAPS_5, 1.0, 2'(mode),
               FILTER_CONV);
    end
  endtask
endclass

// 5x5 convolution with random coefficients, edge enhancement per component and both clamps
class afl_scale_conv_test extends afl_resample_test;
  function new();
    super.new("scale_conv");
  endfunction

  virtual task run();
    fast_memory();
    for (int unsigned i = 0; i < 6; i++) begin
      afl_job job = output_job(
          $sformatf("convolution %0d", i), 40, 24, i % 3 == 2 ? FMT_A2R10G10B10 : FMT_RGBA16F
      );
      scale_layer(job, 0, random_source_format(1'b0), 1, 1, 38, 22, 38 << 16, 22 << 16, TAPS_5,
                  TAPS_5, 1'(i % 2), 1'($urandom_range(1, 0)), 1'($urandom_range(1, 0)));
      job.slots[0].filter_mode = FILTER_CONV;
      job.slots[0].step_x = 32'h1_0000;
      job.slots[0].step_y = 32'h1_0000;
      job.filter.conv = '{
          16'($urandom_range(511, 0)),
          16'($urandom_range(200, 0) - 100),
          16'($urandom_range(100, 0) - 30),
          16'($urandom_range(60, 0) - 30),
          16'($urandom_range(40, 0) - 20),
          16'($urandom_range(30, 0) - 15) | (i == 3 ? 16'hFC00 : 16'h0000)
      };
      job.filter.log2_coeff_sum = 4'($urandom_range(10, 4));
      job.filter.adjust_factor = 9'($urandom_range(511, 0));
      job.filter.edge_enhance_en = 3'(i == 0 ? 0 : $urandom());
      job.filter.thresh_low = 12'($urandom_range(i < 3 ? 100 : 4095, 0));
      job.filter.thresh_high = i == 4 ? 12'h000 : 12'($urandom_range(4095, 0));
      run_job(job);
    end
  endtask
endclass

// Bypass with every filter mode and length: one tap unchanged
class afl_scale_bypass_test extends afl_resample_test;
  function new();
    super.new("scale_bypass");
  endfunction

  virtual task run();
    fast_memory();
    for (int unsigned i = 0; i < 4; i++) begin
      afl_job job = output_job($sformatf("bypass %0d", i), 40, 20);
      scale_layer(job, 0, random_source_format(), 0, 0, 40, 20, 27 << 16, 33 << 16, 2'(i),
                  2'(3 - i), 1'(i % 2));
      job.slots[0].filter_bypass = 1'b1;
      if (i == 3) begin
        job.slots[0].filter_length_x = TAPS_5;
        job.slots[0].filter_length_y = TAPS_5;
        job.slots[0].filter_mode = FILTER_CONV;
        job.slots[0].step_x = 32'h1_0000;
        job.slots[0].step_y = 32'h1_0000;
      end
      run_job(job);
    end
  endtask
endclass

// Four overlapping ARGB8 layers upscaled 1.5x with 5 taps on 512x256, then the 2:1 and 4:1 rates
class afl_perf_scale_test extends afl_resample_test;
  localparam int unsigned WIDTH = 512;
  localparam int unsigned HEIGHT = 256;
  localparam int unsigned LAYERS = 4;
  localparam real TARGET = 3.5;

  function new();
    super.new("perf_scale");
    watchdog_cycles = 8000000;
  endfunction

  function afl_job scale_frame(string job_name, int unsigned layers, int unsigned width,
                               int unsigned height, real ratio);
    afl_job job = output_job(job_name, width, height, FMT_A8R8G8B8);
    int unsigned source_width = int'($rtoi(real'(width) * ratio));
    int unsigned source_height = int'($rtoi(real'(height) * ratio));
    job.alpha_fill_mode = FILL_OPAQUE;
    for (int unsigned s = 0; s < layers; s++) begin
      scale_layer(job, s, FMT_A8R8G8B8, 0, 0, width, height, longint'(source_width) << 16,
                  longint'(source_height) << 16, TAPS_5, TAPS_5, 1'b0, 1'b0, 1'b0, 2);
      job.slots[s].src_left = 2 << 16;
      job.slots[s].src_top = 2 << 16;
      job.slots[s].src_right = (2 + source_width) << 16;
      job.slots[s].src_bottom = (2 + source_height) << 16;
      job.slots[s].line_shape = 3'd3;
      job.slots[s].geom.pxlg_clamp = 1'b1;
      job.slots[s].luma_wpad = job.slots[s].img_width;
      job.slots[s].luma_hpad = job.slots[s].img_height;
      if (s > 0) begin
        job.source_over(s);
        job.slots[s].k1 = 16'hA000;
      end
    end
    return job;
  endfunction

  virtual task run();
    afl_job job;
    longint unsigned cycles;
    real rate;
    slow_memory();
    env.mem.awready_stall_pct = 10;
    env.mem.wready_stall_pct = 10;

    job = scale_frame("upscale 1.5 four layers", LAYERS, WIDTH, HEIGHT, 1.0 / 1.5);
    prepare(job);
    timed_job(job, "scale_up", cycles);
    rate = real'(LAYERS * WIDTH * HEIGHT) / real'(cycles);
    env.perf.report("upscale_1p5_5tap_pixel_layers_per_clock", rate);
    afl_log::check(
        rate >= TARGET, name, $sformatf(
        "upscaled four-layer rate %0.3f pixel-layers per clock, target %0.1f", rate, TARGET));

    job = scale_frame("downscale 2:1", 1, 256, 128, 2.0);
    prepare(job);
    timed_job(job, "scale_2to1", cycles);
    env.perf.report("downscale_2to1_5tap_pixels_per_clock", real'(256 * 128) / real'(cycles));

    job = scale_frame("downscale 4:1", 1, 128, 64, 4.0);
    prepare(job);
    timed_job(job, "scale_4to1", cycles);
    env.perf.report("downscale_4to1_5tap_pixels_per_clock", real'(128 * 64) / real'(cycles));
  endtask
endclass

// Geometry and filter arithmetic of the model against the specification's worked examples and
// values worked out by hand; needs no block
class afl_model_warp_selftest extends afl_model_selftest;

  function new();
    super.new();
    name = "model_warp_selftest";
  endfunction

  function void check_positions();
    afl_job job = new_job("positions");
    afl_slot_cfg slot = job.slots[0];
    longint pu;
    longint pv;
    int first;
    int count;

    // scale mode at 2:1, destination offset 3
    expect_int("p at 2:1", afl_ref_geom::scale_position(0, 32'h2_0000, 3), 32'h6_8000);
    afl_ref_source::axis_taps(6, 16, 5, 1'b0, 1'b0, first, count);
    expect_int("5-tap first column", first, 4);
    afl_ref_source::axis_taps(6, 16, 1, 1'b1, 1'b0, first, count);
    expect_int("1-tap column", first, 7);
    afl_ref_source::axis_taps(6, 15, 10, 1'b0, 1'b0, first, count);
    expect_int("10-tap first column", first, 2);
    expect_int("p at 1:3", afl_ref_geom::scale_position(32'h5_0000, 32'h5555, 0), 32'h4_AAAA);

    // reciprocal seeds
    expect_int("SEED[0]", afl_ref_geom::seed(0), 8184);
    expect_int("SEED[1]", afl_ref_geom::seed(1), 8168);
    expect_int("SEED[511]", afl_ref_geom::seed(511), 4098);

    // affine identity: the pixel center
    slot.dst_left = 10;
    slot.dst_top = 4;
    slot.geom.matrix = '{32'h0100_0000, 0, 0, 0, 32'h0100_0000, 0, 0, 0, 32'h1000_0000};
    void'(afl_ref_geom::matrix_position(slot, 13, 6, pu, pv));
    expect_int("affine u", pu, 32'h3_8000);
    expect_int("affine v", pv, 32'h2_8000);

    // perspective with w = 1: e = 31, R0 = 8184, R1 = 16777200, one unit short at X = 0.5
    slot.geom.ipt_mode = 1'b1;
    void'(afl_ref_geom::matrix_position(slot, 10, 4, pu, pv));
    expect_int("perspective u at w = 1", pu, 32767);

    // w = 2 (m8 = 2.0): e = 32, M = 2^23, u = 3.5 gives 1.75 less the reciprocal's shortfall
    slot.geom.matrix[8] = 32'h2000_0000;
    void'(afl_ref_geom::matrix_position(slot, 13, 4, pu, pv));
    expect_int("perspective u at w = 2", pu, 114687);
    slot.geom.matrix[8] = -32'sh1000_0000;
    expect_int("perspective w < 0 invalid", afl_ref_geom::matrix_position(slot, 13, 4, pu, pv), 0);

    // mesh: spacing 4, pixel 2 of the first cell, points 0 and 8 pixels of x
    slot.geom.nonfixed_patch = 1'b0;
    slot.geom.log2_hor_space[0] = 2;
    slot.geom.log2_ver_space[0] = 2;
    slot.geom.region_width[0] = 8;
    slot.geom.region_height[0] = 4;
    slot.geom.size_mesh();
    for (int unsigned j = 0; j < slot.geom.mesh_height; j++)
    for (int unsigned i = 0; i < slot.geom.mesh_width; i++)
    slot.geom.set_point(i, j, 8.0 * i + 0.5, 2.0 * j + 0.25);
    afl_ref_geom::mesh_position(slot, 12, 7, pu, pv);
    expect_int("mesh u", pu, 4 * 65536 + 32768);
    expect_int("mesh v", pv, 7 * 16384);

    // fill edges: 2x up over [0, 16) keeps offsets 0 and 31 and fills 32
    slot.src_left = 0;
    slot.src_right = 16 << 16;
    slot.src_top = 0;
    slot.src_bottom = 8 << 16;
    expect_int("fill at offset 0", afl_ref_source::outside(
               slot, afl_ref_geom::scale_position(0, 32'h8000, 0), 0), 0);
    expect_int("fill at offset 31", afl_ref_source::outside(
               slot, afl_ref_geom::scale_position(0, 32'h8000, 31), 0), 0);
    expect_int("fill at offset 32", afl_ref_source::outside(
               slot, afl_ref_geom::scale_position(0, 32'h8000, 32), 0), 1);

    // warp point sx = -0x8000 lies on the left edge, sx = 16 - 0.5 on the right one
    expect_int("fill at sx -0.5", afl_ref_source::outside(slot, -64'sh8000, 0), 0);
    expect_int("fill below sx -0.5", afl_ref_source::outside(slot, -64'sh8001, 0), 1);
    expect_int("fill at sx 15.5", afl_ref_source::outside(slot, 64'hF_8000, 0), 1);
    expect_int("fill below sx 15.5", afl_ref_source::outside(slot, 64'hF_7FFF, 0), 0);
  endfunction

  function void check_filters();
    int coeff[10] = '{128, 128, 0, 0, 0, 0, 0, 0, 0, 0};
    int samples[10] = '{0, 65535, 0, 0, 0, 0, 0, 0, 0, 0};
    afl_job job = new_job("filters");
    int taps[10];

    expect_int("fixed half way", afl_ref_filter::tap_sum_fixed(2, coeff, samples), 32768);
    samples = '{-98303, -98303, 0, 0, 0, 0, 0, 0, 0, 0};
    coeff   = '{-512, 511, 257, 0, 0, 0, 0, 0, 0, 0};
    expect_int("fixed negative floor", afl_ref_filter::tap_sum_fixed(2, coeff, samples), 384);
    samples = '{524287, 524287, 524287, 0, 0, 0, 0, 0, 0, 0};
    coeff   = '{511, 511, 0, 0, 0, 0, 0, 0, 0, 0};
    expect_int("fixed saturates", afl_ref_filter::tap_sum_fixed(2, coeff, samples), 524287);

    // block floating point: 1.0 and 2^-24 at 128 each; the tiny tap truncates to 0 or -1
    coeff   = '{128, 128, 0, 0, 0, 0, 0, 0, 0, 0};
    samples = '{16'h3C00, 16'h0001, 0, 0, 0, 0, 0, 0, 0, 0};
    expect16("BFP 1.0 + tiny", afl_ref_filter::tap_sum_half(2, coeff, samples), 16'h3800);
    samples = '{16'h3C00, 16'h8001, 0, 0, 0, 0, 0, 0, 0, 0};
    expect16("BFP 1.0 - tiny", afl_ref_filter::tap_sum_half(2, coeff, samples), 16'h3800);
    samples = '{16'h0003, 16'h0001, 0, 0, 0, 0, 0, 0, 0, 0};
    expect16("BFP subnormals", afl_ref_filter::tap_sum_half(2, coeff, samples), 16'h0002);
    samples = '{16'h7BFF, 16'h7BFF, 0, 0, 0, 0, 0, 0, 0, 0};
    coeff   = '{256, 256, 0, 0, 0, 0, 0, 0, 0, 0};
    expect16("BFP overflow", afl_ref_filter::tap_sum_half(2, coeff, samples), 16'h7C00);
    samples = '{16'h7E00, 16'h3C00, 0, 0, 0, 0, 0, 0, 0, 0};
    coeff   = '{0, 256, 0, 0, 0, 0, 0, 0, 0, 0};
    expect16("BFP NaN at coefficient 0", afl_ref_filter::tap_sum_half(2, coeff, samples), 16'h3C00);
    samples = '{16'h7C00, 16'h7C00, 0, 0, 0, 0, 0, 0, 0, 0};
    coeff   = '{300, -44, 0, 0, 0, 0, 0, 0, 0, 0};
    expect16("BFP Inf - Inf", afl_ref_filter::tap_sum_half(2, coeff, samples), 16'h7E00);
    samples = '{16'h7C00, 16'h3C00, 0, 0, 0, 0, 0, 0, 0, 0};
    coeff   = '{-20, 276, 0, 0, 0, 0, 0, 0, 0, 0};
    expect16("BFP -Inf", afl_ref_filter::tap_sum_half(2, coeff, samples), 16'hFC00);
    samples = '{16'h3C00, 16'hBC00, 0, 0, 0, 0, 0, 0, 0, 0};
    coeff   = '{128, 128, 0, 0, 0, 0, 0, 0, 0, 0};
    expect16("BFP exact zero", afl_ref_filter::tap_sum_half(2, coeff, samples), 16'h0000);

    // default 2-tap and LDC mirror
    afl_ref_filter::poly_coeff(job, job.slots[0], 1'b0, 2, 5, taps);
    expect_int("2-tap phase 5", taps[1], 40);
    job.filter.ldc[15] = '{-7, 100, 180, -17};
    afl_ref_filter::ldc_coeff(job, 17, taps);
    expect_int("LDC phase 17 tap 0", taps[0], -17);
    expect_int("LDC phase 17 tap 3", taps[3], -7);
    expect_int("S10 of 0xFC0A", afl_ref_filter::s10(16'hFC0A), 10);
    expect_int("S10 of 0x0200", afl_ref_filter::s10(16'h0200), -512);

    // default 5-tap table, 1:1 band phase 16 and 4:1 band read from the document
    afl_ref_filter::poly_coeff(job, job.slots[0], 1'b0, 5, 16, taps);
    expect_int("5-tap 1:1 phase 16 c2", taps[2], 156);
    expect_int("5-tap 1:1 phase 16 c4", taps[4], -28);
    job.slots[0].step_y = 32'h2_0000;
    afl_ref_filter::poly_coeff(job, job.slots[0], 1'b1, 5, 0, taps);
    expect_int("5-tap 2:1 phase 0 c1", taps[1], 63);
  endfunction

  virtual task run();
    check_positions();
    check_filters();
  endtask
endclass
// One scale-mode slot from plusargs, for reducing a failure to a short case:
// +taps_x=N +taps_y=N (length codes), +src_w=N +src_h=N over a 16x8 destination, +format=N (index
// into the scale formats), +bypass=1, +mode=N (filter mode), +transpose=1, +flips=N, +override=1,
// +clamp=0, +fraction_x=N +fraction_y=N (added to the source corners, in 2^-16), +dump_x=N
// +dump_y=N (corner of the source pixels printed)
class afl_scale_one_test extends afl_resample_test;
  function new();
    super.new("scale_one");
  endfunction

  function int unsigned arg(string key, int unsigned fallback);
    int unsigned value = fallback;
    void'($value$plusargs({key, "=%d"}, value));
    return value;
  endfunction

  virtual task run();
    afl_job job = output_job("scale_one", 16, 8);
    afl_slot_cfg slot = job.slots[0];
    int unsigned width = arg("src_w", 32);
    int unsigned height = arg("src_h", 8);
    int unsigned flips = arg("flips", 0);
    scale_layer(job, 0, SCALE_FORMATS[arg("format", 0)], 0, 0, 16, 8, width << 16, height << 16,
                2'(arg("taps_x", TAPS_2)), 2'(arg("taps_y", TAPS_1)), 1'(arg("transpose", 0)),
                1'(flips), 1'(flips >> 1));
    slot.src_left = 5 << 16;
    slot.src_top = 5 << 16;
    slot.src_right = (5 + width) << 16;
    slot.src_bottom = (5 + height) << 16;
    slot.filter_bypass = 1'(arg("bypass", 0));
    slot.filter_mode = 2'(arg("mode", FILTER_POLYPHASE));
    slot.geom.pxlg_clamp = 1'(arg("clamp", 1));
    slot.src_left += arg("fraction_x", 0);
    slot.src_top += arg("fraction_y", 0);
    slot.src_right += arg("fraction_x", 0);
    slot.src_bottom += arg("fraction_y", 0);
    job.filter.filter_override = 1'(arg("override", 0));
    run_job(job);
    dump_source(slot, int'(arg("dump_x", 3)), int'(arg("dump_y", 4)));
  endtask
endclass
