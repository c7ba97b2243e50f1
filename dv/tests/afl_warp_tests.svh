// Warp and mesh tests

virtual class afl_warp_test extends afl_resample_test;

  function new(string name);
    super.new(name);
  endfunction

  // A warp slot reading an img_width x img_height image; the source rectangle is the image less
  // `inset` pixels on each side, so clamped taps must stop at the rectangle and not the image
  function void warp_layer(afl_job job, int unsigned index, bit [9:0] format, bit [1:0] geo_mode,
                           int unsigned dst_x, int unsigned dst_y, int unsigned dst_width,
                           int unsigned dst_height, int unsigned img_width, int unsigned img_height,
                           int unsigned inset = 0);
    afl_slot_cfg slot = job.slots[index];
    job.make_layer(index, format, img_width, img_height, 0, 0, dst_x, dst_y, dst_width, dst_height);
    slot.src_left = inset << 16;
    slot.src_top = inset << 16;
    slot.src_right = (img_width - inset) << 16;
    slot.src_bottom = (img_height - inset) << 16;
    if (inset > 0 && $urandom_range(1, 0)) begin
      slot.src_left += $urandom_range(65535, 1);
      slot.src_bottom -= $urandom_range(65535, 1);
    end
    slot.geo_mode = geo_mode;
    slot.filter_mode = FILTER_LDC;
    slot.filter_length_x = TAPS_5;
    slot.filter_length_y = TAPS_5;
    slot.filter_bypass = 1'b0;
    slot.line_shape = 3'($urandom_range(3, 0));
    slot.luma_wpad = img_width + $urandom_range(8, 0);
    slot.luma_hpad = img_height + $urandom_range(2, 0);
    slot.chroma_wpad = slot.luma_wpad;
    slot.chroma_hpad = slot.luma_hpad;
    slot.geom.pxlg_clamp = pick_clamp();
    slot.override_r = 16'h3A00;
    slot.override_g = 16'hB400;
    slot.override_b = 16'h4100;
    slot.override_a = 16'h6000;
  endfunction

  // Source position = centre_src + scale R(angle) (X - centre_dst) in pixel-centre coordinates
  static function void rotation(real angle_degrees, real scale_x, real scale_y, real dst_cx,
                                real dst_cy, real src_cx, real src_cy, output real value[6]);
    real angle = angle_degrees * 3.14159265358979 / 180.0;
    value[0] = scale_x * $cos(angle);
    value[1] = -scale_y * $sin(angle);
    value[3] = scale_x * $sin(angle);
    value[4] = scale_y * $cos(angle);
    value[2] = src_cx - value[0] * dst_cx - value[1] * dst_cy;
    value[5] = src_cy - value[3] * dst_cx - value[4] * dst_cy;
  endfunction

  // Matrix of an affine map with w = g X + h Y + 1 (perspective when g or h is not 0)
  static function void set_affine(afl_slot_cfg slot, real value[6], real g = 0.0, real h = 0.0);
    real matrix[9] = '{value[0], value[1], value[2], value[3], value[4], value[5], g, h, 1.0};
    slot.geom.ipt_mode = g != 0.0 || h != 0.0;
    slot.geom.set_matrix(matrix);
  endfunction

  // Mesh over the slot's destination rectangle from an affine map and a ripple
  static function void set_mesh(afl_slot_cfg slot, int unsigned columns, int unsigned rows,
                                int unsigned log2_x, int unsigned log2_y, real value[6],
                                real ripple);
    slot.geom.set_mesh_regions(slot.dst_right - slot.dst_left, slot.dst_bottom - slot.dst_top,
                               columns, rows, log2_x, log2_y, columns > 1 || rows > 1);
    slot.geom.warp_points(value, ripple);
  endfunction

endclass

// Rotations and scales by the affine matrix, default and random LDC coefficients
class afl_warp_affine_test extends afl_warp_test;
  function new();
    super.new("warp_affine");
  endfunction

  virtual task run();
    real angles[6] = '{0.0, 7.5, 19.0, 33.0, 90.0, 180.0};
    real value [6];
    slow_memory();
    foreach (angles[i]) begin
      afl_job job = output_job($sformatf("affine %0.1f degrees", angles[i]), 48, 30);
      real scale = 0.7 + 0.15 * i;
      warp_layer(job, 0, random_source_format(), GEO_MATRIX, 2, 1, 44, 28, 40, 32, i % 2 ? 3 : 0);
      rotation(angles[i], scale, scale * 1.1, 22.0, 14.0, 20.0, 16.0, value);
      set_affine(job.slots[0], value);
      job.slots[0].src_mask_fill = 1'(i % 3 == 1);
      if (i % 2) job.filter.random_ldc();
      if (i == 5) job.slots[0].filter_bypass = 1'b1;
      run_job(job);
    end
  endtask
endclass

// FP16 sources through the LDC filter: large, tiny and special values under each handling mode
class afl_warp_fp16_test extends afl_warp_test;
  function new();
    super.new("warp_fp16");
  endfunction

  virtual task run();
    real value[6];
    int unsigned errors;
    fast_memory();
    for (int unsigned mode = 0; mode < 3; mode++) begin
      afl_job job = output_job($sformatf("fp16 LDC mode %0d", mode), 36, 20);
      warp_layer(job, 0, FMT_RGBA16F, GEO_MATRIX, 1, 1, 34, 18, 30, 24, 1);
      rotation(9.0 + 20.0 * mode, 0.85, 0.9, 17.0, 9.0, 15.0, 12.0, value);
      set_affine(job.slots[0], value, 0.0, mode == 2 ? 0.004 : 0.0);
      job.slots[0].fp16_mode = 2'(mode);
      job.out_fp16_mode = 2'd0;
      if (mode == 1) job.filter.random_ldc();
      prepare(job);
      fill_half_plane(job.slots[0], mode == 0 ? 4 : 20);
      ring(job);
      check_report(job, END_DONE);
      env.mem.wait_idle(10000);
      sb.expect_job(job);
      check_irq(IRQ_DONE);
      env.apb.write_check(REG_WARN, 32'hFFFF_FFFF);
      errors = afl_log::error_count;
      sb.check(job.name);
      if (afl_log::error_count != errors) resync(job);
    end
  endtask
endclass

// Perspective tilts, over a second layer
class afl_warp_perspective_test extends afl_warp_test;
  function new();
    super.new("warp_perspective");
  endfunction

  virtual task run();
    real value[6];
    slow_memory();
    for (int unsigned i = 0; i < 5; i++) begin
      afl_job job = output_job($sformatf("perspective %0d", i), 52, 36);
      real g = (real'($urandom_range(200, 0)) - 100.0) / 8000.0;
      real h = (real'($urandom_range(200, 0)) - 100.0) / 6000.0;
      job.make_layer(0, FMT_A8R8G8B8, 52, 36, 0, 0, 0, 0, 52, 36);
      warp_layer(job, 1, random_source_format(), GEO_MATRIX, 3, 2, 46, 32, 48, 40, i % 2);
      rotation(real'($urandom_range(40, 0)) - 20.0, 0.9, 1.0, 23.0, 16.0, 24.0, 20.0, value);
      set_affine(job.slots[1], value, g, h);
      job.source_over(1);
      job.slots[1].k1 = 16'hE000;
      job.slots[1].src_mask_fill = 1'(i % 2);
      if (i == 3) job.filter.random_ldc();
      run_job(job);
    end
  endtask
endclass

// Perspective with W <= 0 inside the rectangle, positions that saturate, affine positions far
// outside U14.16, each under both edge modes
class afl_warp_invalid_test extends afl_warp_test;
  function new();
    super.new("warp_invalid");
  endfunction

  virtual task run();
    real value[6];
    fast_memory();
    for (int unsigned fill = 0; fill < 2; fill++) begin
      afl_job job = output_job($sformatf("horizon, fill %0d", fill), 40, 32);
      warp_layer(job, 0, random_source_format(), GEO_MATRIX, 0, 0, 40, 32, 36, 30, 2);
      rotation(5.0, 1.0, 1.0, 20.0, 4.0, 18.0, 4.0, value);

      // w falls to 0 at row 19 and is negative below; rows just above it saturate
      set_affine(job.slots[0], value, 0.0, -1.0 / 19.5);
      job.slots[0].src_mask_fill = 1'(fill);
      run_job(job);

      job = output_job($sformatf("w negative everywhere, fill %0d", fill), 24, 12);
      warp_layer(job, 0, FMT_A8B8G8R8, GEO_MATRIX, 0, 0, 24, 12, 20, 10);
      rotation(0.0, 1.0, 1.0, 0.0, 0.0, 0.0, 0.0, value);
      set_affine(job.slots[0], value, 0.0, 0.0);
      job.slots[0].geom.ipt_mode  = 1'b1;
      job.slots[0].geom.matrix[8] = -32'sh1000_0000;
      job.slots[0].src_mask_fill  = 1'(fill);
      run_job(job);

      job = output_job($sformatf("affine far outside, fill %0d", fill), 32, 16);
      warp_layer(job, 0, random_source_format(), GEO_MATRIX, 0, 0, 32, 16, 24, 12, 1);
      rotation(0.0, 1.0, 1.0, 0.0, 0.0, 0.0, 0.0, value);
      set_affine(job.slots[0], value);
      job.slots[0].geom.matrix[0] = 32'sh7FFF_FFFF;
      job.slots[0].geom.matrix[2] = fill ? 32'sh7FFF_0000 : -32'sh7FFF_0000;
      job.slots[0].geom.matrix[5] = 32'sh0004_0000;
      job.slots[0].src_mask_fill  = 1'(fill);
      run_job(job);
    end
  endtask
endclass

// A warp that samples outside its source rectangle, clamped (mode 0) and filled (mode 1), by matrix
// and by mesh
class afl_warp_edge_modes_test extends afl_warp_test;
  function new();
    super.new("warp_edge_modes");
  endfunction

  virtual task run();
    real value[6];
    fast_memory();
    for (int unsigned fill = 0; fill < 2; fill++) begin
      afl_job job = output_job($sformatf("matrix past the edges, fill %0d", fill), 44, 30);
      warp_layer(job, 0, random_source_format(), GEO_MATRIX, 0, 0, 44, 30, 30, 20, 4);
      rotation(12.0, 0.8, 0.8, 22.0, 15.0, 15.0, 10.0, value);
      set_affine(job.slots[0], value);
      job.slots[0].src_mask_fill = 1'(fill);
      job.slots[0].k1 = 16'hFFFF;
      run_job(job);

      if (num_slots < MAX_SLOTS) continue;
      job = output_job($sformatf("mesh past the edges, fill %0d", fill), 40, 28);
      warp_layer(job, 0, random_source_format(), GEO_MESH, 2, 2, 36, 24, 28, 18, 3);
      rotation(-8.0, 1.1, 1.0, 18.0, 12.0, 14.0, 9.0, value);
      set_mesh(job.slots[0], 1, 1, 2, 2, value, 1.5);
      job.slots[0].src_mask_fill = 1'(fill);
      run_job(job);
    end
  endtask
endclass

// Mesh at spacings 1, 4 and 16, four by four regions with mixed spacings, narrow last cells, and
// region fields that NonFixedPatchEn 0 ignores
class afl_warp_mesh_test extends afl_warp_test;
  function new();
    super.new("warp_mesh");
  endfunction

  virtual task run();
    real value[6];
    int unsigned spacings[3] = '{0, 2, 4};
    slow_memory();
    foreach (spacings[i]) begin
      afl_job job = output_job($sformatf("mesh spacing %0d", 1 << spacings[i]), 48, 34);
      warp_layer(job, 0, random_source_format(), GEO_MESH, 1, 1, 45, 33, 44, 36, i);
      rotation(6.0 * i, 0.9, 1.0, 22.0, 16.0, 22.0, 17.0, value);
      set_mesh(job.slots[0], 1, 1, spacings[i], spacings[i], value, 0.8);
      if (i == 1) begin
        job.slots[0].geom.hor_region_num  = 2'd3;
        job.slots[0].geom.region_width[0] = 3;
      end
      job.slots[0].src_mask_fill = 1'(i % 2);
      run_job(job);
    end

    begin
      afl_job job = output_job("mesh 4x4 regions", 60, 40);
      afl_slot_cfg slot;
      warp_layer(job, 0, random_source_format(), GEO_MESH, 0, 0, 60, 40, 56, 40, 1);
      slot = job.slots[0];
      rotation(-11.0, 1.0, 0.95, 30.0, 20.0, 28.0, 20.0, value);
      slot.geom.nonfixed_patch = 1'b1;
      slot.geom.hor_region_num = 2'd3;
      slot.geom.ver_region_num = 2'd3;
      slot.geom.region_width   = '{13, 16, 7, 24};
      slot.geom.region_height  = '{5, 12, 17, 6};
      slot.geom.log2_hor_space = '{2, 4, 0, 3};
      slot.geom.log2_ver_space = '{1, 3, 4, 2};
      slot.geom.size_mesh();
      slot.geom.warp_points(value, 1.2);
      job.make_layer(1, FMT_A8B8G8R8, 60, 40, 0, 0, 0, 0, 60, 40);
      job.source_over(1);
      job.slots[1].k1 = 16'h4000;
      run_job(job);
    end
  endtask
endclass

// Mesh spacings of 32, 64 and 128, alone and mixed with narrow ones in four by four regions
class afl_warp_mesh_wide_test extends afl_warp_test;
  function new();
    super.new("warp_mesh_wide");
    watchdog_cycles = 6000000;
  endfunction

  virtual task run();
    real value[6];
    int unsigned spacings[3] = '{5, 6, 7};
    slow_memory();
    foreach (spacings[i]) begin
      afl_job job = output_job($sformatf("mesh spacing %0d", 1 << spacings[i]), 204, 76);
      warp_layer(job, 0, random_source_format(), GEO_MESH, 2, 2, 200, 72, 196, 76, i);
      rotation(5.0 + 4.0 * i, 0.95, 1.0, 100.0, 36.0, 98.0, 38.0, value);
      set_mesh(job.slots[0], 1, 1, spacings[i], spacings[i], value, 2.5);
      job.slots[0].src_mask_fill = 1'(i % 2);
      run_job(job);
    end

    begin
      afl_job job = output_job("mesh 4x4 regions up to 128", 300, 160);
      afl_slot_cfg slot;
      warp_layer(job, 0, random_source_format(), GEO_MESH, 0, 0, 300, 160, 296, 164, 1);
      slot = job.slots[0];
      rotation(-9.0, 1.0, 0.95, 150.0, 80.0, 148.0, 82.0, value);
      slot.geom.nonfixed_patch = 1'b1;
      slot.geom.hor_region_num = 2'd3;
      slot.geom.ver_region_num = 2'd3;
      slot.geom.region_width   = '{128, 70, 40, 62};
      slot.geom.region_height  = '{40, 64, 32, 24};
      slot.geom.log2_hor_space = '{7, 5, 6, 3};
      slot.geom.log2_ver_space = '{6, 3, 5, 7};
      slot.geom.size_mesh();
      slot.geom.warp_points(value, 3.0);
      job.make_layer(1, FMT_A8B8G8R8, 300, 160, 0, 0, 0, 0, 300, 160);
      job.source_over(1);
      job.slots[1].k1 = 16'h4000;
      run_job(job);
    end
  endtask
endclass

// Mesh read errors end the job in READ_BUS; mesh and filter configuration errors are refused
class afl_warp_mesh_errors_test extends afl_warp_test;
  function new();
    super.new("warp_mesh_errors");
  endfunction

  function afl_job mesh_job(string job_name);
    afl_job job = output_job(job_name, 40, 24);
    real value[6];
    warp_layer(job, 0, FMT_A8R8G8B8, GEO_MESH, 0, 0, 40, 24, 40, 24);
    rotation(3.0, 1.0, 1.0, 20.0, 12.0, 20.0, 12.0, value);
    set_mesh(job.slots[0], 2, 2, 2, 2, value, 0.5);
    return job;
  endfunction

  task run_read_error(bit [1:0] resp);
    afl_job job = mesh_job(resp == AFL_RESP_SLVERR ? "mesh SLVERR" : "mesh DECERR");
    afl_slot_cfg slot = job.slots[0];
    prepare(job);
    env.mem.add_rd_error("mesh rows",
                         afl_addr_t'(slot.geom.mesh_addr + MESH_POINT_BYTES * slot.geom.mesh_pad),
                         MESH_POINT_BYTES * slot.geom.mesh_pad, resp);
    ring(job);
    check_report(job, END_BUS, ERR_READ_BUS);
    env.mem.wait_idle(10000);
    env.mem.clear_errors();
    sb.expect_partial(job, 1'b0);
    check_irq(IRQ_ERROR);
    env.apb.write_check(REG_WARN, 32'hFFFF_FFFF);
    sb.check(job.name);
  endtask

  virtual task run();
    afl_job job;
    fast_memory();
    if (num_slots < MAX_SLOTS) begin
      run_config_error(mesh_job("mesh in the small build"), ERR_FEATURE, 1'b1, 3'd0);
      run_small_job("after the refused mesh");
      return;
    end

    run_read_error(AFL_RESP_SLVERR);
    run_small_job("after SLVERR");
    run_read_error(AFL_RESP_DECERR);
    run_small_job("after DECERR");

    // regions that do not add up to the destination rectangle
    job = mesh_job("mesh regions too narrow");
    job.slots[0].geom.region_width[1] -= 1;
    run_config_error(job, ERR_MESH_CONFIG, 1'b1, 3'd0);
    job = mesh_job("mesh regions too tall");
    job.slots[0].geom.region_height[0] += 2;
    run_config_error(job, ERR_MESH_CONFIG, 1'b1, 3'd0);

    // pad below the point count, pad not a multiple of 4, base not a multiple of 32
    job = mesh_job("mesh pad too small");
    job.slots[0].geom.set_pad((job.slots[0].geom.mesh_width - 1) / 4 * 4);
    run_config_error(job, ERR_MESH_CONFIG, 1'b1, 3'd0);
    job = mesh_job("mesh pad not a multiple of 4");
    job.slots[0].geom.set_pad((job.slots[0].geom.mesh_width + 3) / 4 * 4 + 1);
    run_config_error(job, ERR_ALIGNMENT, 1'b1, 3'd0);
    job = mesh_job("mesh base misaligned");
    job.place(heap);
    job.slots[0].geom.mesh_addr += 16;
    run_config_error(job, ERR_ALIGNMENT, 1'b1, 3'd0, 1'b1);

    // filter modes and lengths against the geometry mode
    job = mesh_job("LDC with 2-tap lengths");
    job.slots[0].filter_length_x = TAPS_2;
    run_config_error(job, ERR_FILTER_TAPS, 1'b1, 3'd0);
    job = mesh_job("polyphase filter on a warp");
    job.slots[0].filter_mode = FILTER_POLYPHASE;
    run_config_error(job, ERR_FILTER_TAPS, 1'b1, 3'd0);
    job = output_job("LDC filter in scale mode", 20, 10);
    scale_layer(job, 2, FMT_A8R8G8B8, 0, 0, 20, 10, 20 << 16, 10 << 16, TAPS_5, TAPS_5);
    job.slots[2].filter_mode = FILTER_LDC;
    run_config_error(job, ERR_FILTER_TAPS, 1'b1, 3'd2);
    job = output_job("convolution with 2 taps", 20, 10);
    scale_layer(job, 1, FMT_A8R8G8B8, 0, 0, 20, 10, 20 << 16, 10 << 16, TAPS_2, TAPS_5);
    job.slots[1].filter_mode = FILTER_CONV;
    run_config_error(job, ERR_FILTER_TAPS, 1'b1, 3'd1);
    job = output_job("convolution at 2:1", 20, 10);
    scale_layer(job, 1, FMT_A8R8G8B8, 0, 0, 20, 10, 40 << 16, 20 << 16, TAPS_5, TAPS_5);
    job.slots[1].filter_mode = FILTER_CONV;
    run_config_error(job, ERR_CONV_RATIO, 1'b1, 3'd1);
    run_small_job("after the refused configurations");
  endtask
endclass

// Warp rates on 512x256 under 200 cycles of latency: an affine warp with a small rotation, then
// the mesh at spacings 1, 4 and 16. The mesh of a pass is read ahead, so at spacing 4 and above a
// mesh warp must keep within 10 % of the same warp by matrix, which reads nothing but pixels.
// Without R stalls each spacing must reach 90 % of the rate that the specification states.
class afl_perf_warp_test extends afl_warp_test;
  localparam int unsigned WIDTH = 512;
  localparam int unsigned HEIGHT = 256;
  localparam real MESH_SHARE = 0.9;
  localparam real STATED_MESH_RATE[3] = '{2.0, 3.6, 3.7};

  function new();
    super.new("perf_warp");
    watchdog_cycles = 12000000;
  endfunction

  function afl_job warp_frame(string job_name, bit [1:0] geo_mode, int unsigned log2_space);
    afl_job job = output_job(job_name, WIDTH, HEIGHT, FMT_A8R8G8B8);
    real value[6];
    job.alpha_fill_mode = FILL_OPAQUE;
    warp_layer(job, 0, FMT_A8R8G8B8, geo_mode, 0, 0, WIDTH, HEIGHT, WIDTH + 8, HEIGHT + 8);
    job.slots[0].line_shape = 3'd1;
    job.slots[0].geom.pxlg_clamp = 1'b1;
    rotation(4.0, 1.0, 1.0, WIDTH / 2, HEIGHT / 2, WIDTH / 2 + 4, HEIGHT / 2 + 4, value);
    if (geo_mode == GEO_MATRIX) set_affine(job.slots[0], value);
    else set_mesh(job.slots[0], 1, 1, log2_space, log2_space, value, 0.0);
    return job;
  endfunction

  virtual task run();
    afl_job job;
    longint unsigned cycles;
    real matrix_rate;
    real rate;
    int unsigned spacings[3] = '{0, 2, 4};
    slow_memory();
    env.mem.awready_stall_pct = 10;
    env.mem.wready_stall_pct = 10;

    job = warp_frame("affine rotation 4 degrees", GEO_MATRIX, 0);
    prepare(job);
    timed_job(job, "warp_affine", cycles);
    matrix_rate = real'(WIDTH * HEIGHT) / real'(cycles);
    env.perf.report("warp_affine_pixels_per_clock", matrix_rate);

    if (num_slots < MAX_SLOTS) return;
    foreach (spacings[i]) begin
      job = warp_frame($sformatf("mesh spacing %0d", 1 << spacings[i]), GEO_MESH, spacings[i]);
      prepare(job);
      timed_job(job, "warp_mesh", cycles);
      rate = real'(WIDTH * HEIGHT) / real'(cycles);
      env.perf.report($sformatf("warp_mesh_spacing_%0d_pixels_per_clock", 1 << spacings[i]), rate);
      if (spacings[i] >= 2)
        afl_log::check(rate >= MESH_SHARE * matrix_rate, name, $sformatf(
                       "mesh spacing %0d: %0.3f pixels per clock, below %0.0f %% of the matrix warp's %0.3f",
                       1 << spacings[i],
                       rate,
                       100.0 * MESH_SHARE,
                       matrix_rate
                       ));
    end

    // the case of the specification's mesh table: no R stalls, no other reads
    env.mem.rvalid_hold_pct = 0;
    foreach (spacings[i]) begin
      job = warp_frame($sformatf("mesh spacing %0d, no stalls", 1 << spacings[i]), GEO_MESH,
                       spacings[i]);
      prepare(job);
      timed_job(job, "warp_mesh", cycles);
      rate = real'(WIDTH * HEIGHT) / real'(cycles);
      env.perf.report($sformatf("warp_mesh_spacing_%0d_no_stall_pixels_per_clock", 1 << spacings[i]
                      ), rate);
      afl_log::check(rate >= MESH_SHARE * STATED_MESH_RATE[i], name, $sformatf(
                     "mesh spacing %0d without stalls: %0.3f pixels per clock, the specification states %0.2f",
                     1 << spacings[i],
                     rate,
                     STATED_MESH_RATE[i]
                     ));
    end
  endtask
endclass

// One warp slot from plusargs, for reducing a failure to a short case: +angle=DEGREES,
// +scale=PERCENT, +scale_y=PERCENT, +perspective=1, +mesh=LOG2SPACING, +fill=1, +inset=N,
// +format=N, +bypass=1, +clamp=0, +random_ldc=1, +width=N +height=N (destination), +dump_x=N +dump_y=N
class afl_warp_one_test extends afl_warp_test;
  function new();
    super.new("warp_one");
  endfunction

  function int unsigned arg(string key, int unsigned fallback);
    int unsigned value = fallback;
    void'($value$plusargs({key, "=%d"}, value));
    return value;
  endfunction

  virtual task run();
    int unsigned width = arg("width", 16);
    int unsigned height = arg("height", 8);
    afl_job job = output_job("warp_one", width, height);
    afl_slot_cfg slot = job.slots[0];
    int unsigned mesh = arg("mesh", 8);
    real scale = real'(arg("scale", 100)) / 100.0;
    real scale_y = real'(arg("scale_y", arg("scale", 100))) / 100.0;
    real value[6];
    warp_layer(job, 0, SCALE_FORMATS[arg("format", 0)], mesh < 8 ? GEO_MESH : GEO_MATRIX, 0, 0,
               width, height, width + 8, height + 8, arg("inset", 0));
    rotation(real'(arg("angle", 0)), scale, scale_y, width / 2, height / 2, width / 2 + 4,
             height / 2 + 4, value);
    if (mesh < 8) set_mesh(slot, 1, 1, mesh, mesh, value, 0.0);
    else set_affine(slot, value, 0.0, arg("perspective", 0) ? 0.01 : 0.0);
    slot.src_mask_fill   = 1'(arg("fill", 0));
    slot.filter_bypass   = 1'(arg("bypass", 0));
    slot.geom.pxlg_clamp = 1'(arg("clamp", 1));
    if (arg("random_ldc", 0)) job.filter.random_ldc();
    run_job(job);
    dump_source(slot, int'(arg("dump_x", 0)), int'(arg("dump_y", 0)));
  endtask
endclass

// One cache way for a line shape: NV12 slots of shape 0 take every way but one, and the ARGB8
// slot of shape 1 or 2 warps and scales with the one left. The NV12 slots are culled by a clear
// rectangle, so they count as streams for the division of ways and never read a pixel.
class afl_cache_one_way_test extends afl_warp_test;
  function new();
    super.new("cache_one_way");
  endfunction

  function afl_job one_way_job(string job_name, bit [2:0] shape);
    afl_job job = output_job(job_name, 64, 40);
    int unsigned last = num_slots - 1;
    job.set_clear(0, 0, 0, 64, 40);
    for (int unsigned s = 0; s < last; s++) begin
      job.make_layer(s, FMT_NV12, 64, 40, 0, 0, 0, 0, 64, 40);
      job.slots[s].clear_mask = 8'h01;
      job.slots[s].line_shape = 3'd0;
    end
    return job;
  endfunction

  virtual task run();
    real value[6];
    int unsigned last = num_slots - 1;
    fast_memory();
    for (int unsigned shape = 1; shape <= 2; shape++) begin
      afl_job job = one_way_job($sformatf("one way, shape %0d, 1 tap at 2:1", shape), 3'(shape));
      scale_layer(job, last, FMT_A8R8G8B8, 0, 0, 64, 40, 128 << 16, 80 << 16, TAPS_1, TAPS_1);
      job.slots[last].line_shape = 3'(shape);
      run_job(job);

      job = one_way_job($sformatf("one way, shape %0d, warp", shape), 3'(shape));
      warp_layer(job, last, FMT_A8R8G8B8, GEO_MATRIX, 0, 0, 64, 40, 72, 48, 1);
      rotation(17.0, 1.1, 1.1, 32.0, 20.0, 36.0, 24.0, value);
      set_affine(job.slots[last], value);
      job.slots[last].line_shape = 3'(shape);
      job.slots[last].geom.pxlg_clamp = 1'b1;
      run_job(job);

      job = one_way_job($sformatf("one way, shape %0d, 5 taps at 2:1", shape), 3'(shape));
      scale_layer(job, last, FMT_A8B8G8R8, 0, 0, 64, 40, 128 << 16, 80 << 16, TAPS_5, TAPS_5);
      job.slots[last].line_shape = 3'(shape);
      run_job(job);
    end
  endtask
endclass

// NV12 affine warps with 2-tap and 5-tap vertical chroma upsampling on 256x128, against the
// worst-case rates that the specification states for semi-planar warp quads
class afl_perf_warp_yuv_test extends afl_warp_test;
  localparam int unsigned WIDTH = 256;
  localparam int unsigned HEIGHT = 128;
  localparam real SHARE = 0.9;

  function new();
    super.new("perf_warp_yuv");
    watchdog_cycles = 12000000;
  endfunction

  virtual task run();
    real stated[2] = '{2.0, 1.3};
    real value[6];
    longint unsigned cycles;
    real rate;
    slow_memory();
    env.mem.awready_stall_pct = 10;
    env.mem.wready_stall_pct  = 10;
    for (int unsigned length = 1; length <= 2; length++) begin
      afl_job job = output_job(
          $sformatf(
              "NV12 warp, %0d-tap vertical chroma", length == 1 ? 2 : 5
          ),
          WIDTH,
          HEIGHT,
          FMT_A8R8G8B8
      );
      job.alpha_fill_mode = FILL_OPAQUE;
      warp_layer(job, 0, FMT_NV12, GEO_MATRIX, 0, 0, WIDTH, HEIGHT, WIDTH + 8, HEIGHT + 8);
      job.slots[0].src_left = 0;
      job.slots[0].src_top = 0;
      job.slots[0].src_right = (WIDTH + 8) << 16;
      job.slots[0].src_bottom = (HEIGHT + 8) << 16;
      job.slots[0].luma_wpad = WIDTH + 8;
      job.slots[0].luma_hpad = HEIGHT + 8;
      job.slots[0].chroma_wpad = (WIDTH + 8) / 2;
      job.slots[0].chroma_hpad = (HEIGHT + 8) / 2;
      job.slots[0].line_shape = 3'd1;
      job.slots[0].geom.pxlg_clamp = 1'b1;
      job.slots[0].yuv.length_y = 2'(length);
      rotation(4.0, 1.0, 1.0, WIDTH / 2, HEIGHT / 2, WIDTH / 2 + 4, HEIGHT / 2 + 4, value);
      set_affine(job.slots[0], value);
      prepare(job);
      timed_job(job, "warp_nv12", cycles);
      rate = real'(WIDTH * HEIGHT) / real'(cycles);
      env.perf.report($sformatf("warp_nv12_%0dtap_chroma_pixels_per_clock", length == 1 ? 2 : 5),
                      rate);
      afl_log::check(rate >= SHARE * stated[length-1], name, $sformatf(
                     "%s: %0.3f pixels per clock, the specification states %0.1f",
                     job.name,
                     rate,
                     stated[length-1]
                     ));
    end
  endtask
endclass

// Override fill at the source rectangle's edges. The rectangle's edges lie half a pixel before the
// first centre, so a scale position p or warp point sx is inside when p + 0x8000 is. Each case
// lists the destination columns and rows that must take the override colour, worked out by hand,
// and both the memory and the model's image are checked against that list as well as each other.
class afl_fill_edges_test extends afl_warp_test;
  localparam bit [15:0] ONE = 16'h3C00;

  function new();
    super.new("fill_edges");
  endfunction

  // One ARGB8 slot over the whole output, override colour (1.0, 0, 1.0) and alpha 1.0
  function afl_job edge_job(string job_name, bit [9:0] format, int unsigned img_width,
                            int unsigned img_height, int unsigned dst_width,
                            int unsigned dst_height, longint unsigned left, longint unsigned top,
                            longint unsigned right, longint unsigned bottom);
    afl_job job = output_job(job_name, dst_width, dst_height);
    afl_slot_cfg slot = job.slots[0];
    job.make_layer(0, format, img_width, img_height, 0, 0, 0, 0, dst_width, dst_height);
    slot.src_left = 32'(left);
    slot.src_top = 32'(top);
    slot.src_right = 32'(right);
    slot.src_bottom = 32'(bottom);
    slot.filter_bypass = 1'b0;
    slot.line_shape = 3'($urandom_range(3, 0));
    slot.geom.pxlg_clamp = pick_clamp();
    slot.src_mask_fill = 1'b1;
    slot.override_a = 16'hFFFF;
    slot.override_r = ONE;
    slot.override_g = 16'h0000;
    slot.override_b = ONE;
    return job;
  endfunction

  function afl_job scale_job(string job_name, bit [9:0] format, int unsigned img_width,
                             int unsigned img_height, int unsigned dst_width,
                             int unsigned dst_height, longint unsigned left, longint unsigned top,
                             longint unsigned right, longint unsigned bottom, bit [31:0] step_x,
                             bit [31:0] step_y, bit [1:0] length, bit transpose = 1'b0,
                             bit flip_x = 1'b0, bit flip_y = 1'b0);
    afl_job job = edge_job(job_name, format, img_width, img_height, dst_width, dst_height, left,
                           top, right, bottom);
    afl_slot_cfg slot = job.slots[0];
    slot.geo_mode = GEO_SCALE;
    slot.filter_mode = FILTER_POLYPHASE;
    slot.filter_length_x = length;
    slot.filter_length_y = length;
    slot.step_x = step_x;
    slot.step_y = step_y;
    slot.transpose = transpose;
    slot.flip_x = flip_x;
    slot.flip_y = flip_y;
    slot.geom.set_coefficients(filter_taps(length), filter_taps(length), $urandom_range(3, 1));
    return job;
  endfunction

  // Pure translation by (shift_x, shift_y) pixels, as a perspective matrix with w = 1 or affine
  function afl_job matrix_job(string job_name, bit [9:0] format, int unsigned img_width,
                              int unsigned img_height, int unsigned dst_width,
                              int unsigned dst_height, longint unsigned left, longint unsigned top,
                              longint unsigned right, longint unsigned bottom, real shift_x,
                              real shift_y, bit perspective);
    afl_job job = edge_job(job_name, format, img_width, img_height, dst_width, dst_height, left,
                           top, right, bottom);
    afl_slot_cfg slot = job.slots[0];
    real matrix[9] = '{1.0, 0.0, shift_x, 0.0, 1.0, shift_y, 0.0, 0.0, 1.0};
    slot.geo_mode = GEO_MATRIX;
    slot.filter_mode = FILTER_LDC;
    slot.filter_length_x = TAPS_5;
    slot.filter_length_y = TAPS_5;
    slot.geom.set_matrix(matrix);
    slot.geom.ipt_mode = perspective;
    return job;
  endfunction

  // Zero R and B in every source pixel, so an unfilled pixel shows R = B = 0 whatever the filter
  function void clear_red_blue(afl_slot_cfg slot);
    int unsigned red = argb8_lane(slot.format, 0);
    int unsigned blue = argb8_lane(slot.format, 2);
    for (int unsigned y = 0; y < slot.luma_hpad; y++)
    for (int unsigned x = 0; x < slot.luma_wpad; x++) begin
      afl_addr_t pixel = afl_addr_t'(slot.plane_addr[0] + longint'(y) * slot.plane_pitch[0] + 4 * x);
      sb.image.poke(afl_addr_t'(pixel + red), 8'h00);
      sb.image.poke(afl_addr_t'(pixel + blue), 8'h00);
    end
  endfunction

  function bit [15:0] component(bit from_memory, ref afl_byte_map_t predicted,
                                input afl_addr_t address);
    afl_addr_t high = afl_addr_t'(address + 1);
    if (from_memory) return {env.mem.peek(high), env.mem.peek(address)};
    return {predicted.exists(high) ? predicted[high] : 8'hFF,
            predicted.exists(address) ? predicted[address] : 8'hFF};
  endfunction

  static function bit listed(int values[$], int value);
    foreach (values[i]) if (values[i] == value) return 1'b1;
    return 1'b0;
  endfunction

  static function string list(int values[$]);
    string text = "";
    foreach (values[i]) text = {text, i == 0 ? "" : " ", $sformatf("%0d", values[i])};
    return values.size() == 0 ? "none" : text;
  endfunction

  // Pixels of the output that hold the override colour against the hand-worked columns and rows
  function void check_fill(afl_job job, bit from_memory, ref afl_byte_map_t predicted,
                           input int columns[$], input int rows[$]);
    string source = from_memory ? "memory" : "model";
    int unsigned wrong = 0;
    int unsigned filled = 0;
    for (int unsigned y = 0; y < job.out_height; y++)
    for (int unsigned x = 0; x < job.out_width; x++) begin
      afl_addr_t address = afl_out_layout::sample_address(job, 0, x, y);
      bit [15:0] red = component(from_memory, predicted, address);
      bit [15:0] green = component(from_memory, predicted, afl_addr_t'(address + 2));
      bit [15:0] blue = component(from_memory, predicted, afl_addr_t'(address + 4));
      bit expected = listed(columns, x) || listed(rows, y);
      bit override = red == ONE && green == 16'h0000 && blue == ONE;
      bit plain = red == 16'h0000 && blue == 16'h0000;
      filled += override;
      if (expected ? override : plain) continue;
      wrong++;
      if (wrong <= 12)
        afl_log::info(name, $sformatf(
                      "%s: %s pixel (%0d, %0d) holds R %04h G %04h B %04h, expected %s",
                      job.name,
                      source,
                      x,
                      y,
                      red,
                      green,
                      blue,
                      expected ? "the override colour" : "R = B = 0"
                      ));
    end
    if (wrong != 0)
      afl_log::error(name, $sformatf(
                     "%s: %0d pixels of %s disagree with fill columns {%s} and rows {%s}",
                     job.name,
                     wrong,
                     source,
                     list(columns),
                     list(rows)
                     ));
    else
      afl_log::info(name, $sformatf(
                    "%s: %s has %0d filled pixels, exactly columns {%s} and rows {%s}",
                    job.name,
                    source,
                    filled,
                    list(columns),
                    list(rows)
                    ));
  endfunction

  // The model's bytes are taken before the job ends, because a mismatch resyncs the scoreboard
  task run_edges(afl_job job, int columns[$], int rows[$]);
    afl_byte_map_t predicted;
    prepare(job);
    clear_red_blue(job.slots[0]);
    sb.predict(job, predicted);
    check_fill(job, 1'b0, predicted, columns, rows);
    ring(job);
    finish_job(job);
    check_fill(job, 1'b1, predicted, columns, rows);
  endtask

  virtual task run();
    bit [9:0] formats[4] = '{FMT_A8R8G8B8, FMT_A8B8G8R8, FMT_B8G8R8A8, FMT_R8G8B8A8};
    int none[$];
    fast_memory();

    // 2x up over the whole 16x8 image: p + 1/2 runs from 0.25 to 15.75, so nothing is filled
    run_edges(scale_job("2x up to 32x16", FMT_A8R8G8B8, 16, 8, 32, 16, 0, 0, 16 << 16, 8 << 16,
                        32'h8000, 32'h8000, TAPS_1), none, none);

    // offset 32 gives p + 1/2 = 16.25 and offset 16 gives 8.25
    run_edges(scale_job("2x up to 33x17", FMT_A8R8G8B8, 16, 8, 33, 17, 0, 0, 16 << 16, 8 << 16,
                        32'h8000, 32'h8000, TAPS_1), '{32}, '{16});

    // the flips move those pixels to column 0 and row 0
    run_edges(scale_job("2x up to 33x17, flipped", formats[$urandom_range(3, 0)], 16, 8, 33, 17,
                        0, 0, 16 << 16, 8 << 16, 32'h8000, 32'h8000, TAPS_1, 1'b0, 1'b1, 1'b1),
              '{0}, '{0});

    // source X runs down the destination, reversed by SlotFlipX, and source Y across it
    run_edges(scale_job("2x up, transposed and flipped in x", formats[$urandom_range(3, 0)], 16,
                        8, 17, 33, 0, 0, 16 << 16, 8 << 16, 32'h8000, 32'h8000, TAPS_1, 1'b1,
                        1'b1, 1'b0), '{16}, '{0});

    // X: 1.5:1 over [3.5, 14.4). Offset 7 gives p = 14.25, inside, but p + 1/2 = 14.75 is not.
    // Y: 0.75 over [1.75, 7.05). Offset 7 gives p = 6.875 and p + 1/2 = 7.375, and offset 0
    // gives p = 1.625, left of the edge, while p + 1/2 = 2.125 is inside.
    run_edges(scale_job("fractional rectangle, 1.5:1 by 0.75", formats[$urandom_range(3, 0)], 16,
                        10, 9, 9, 64'h3_8000, 64'h1_C000, 64'hE_6666, 64'h7_0CCD, 32'h1_8000,
                        32'hC000, TAPS_1), '{7, 8}, '{7, 8});

    // X: 5 taps at 2x up over [1.5, 9.25). Offset 15 puts p + 1/2 exactly on the right edge.
    // Y: 5 taps at 2:1 over [0.5, 9.25). Offset 4 gives p = 9.0 and p + 1/2 = 9.5.
    run_edges(scale_job("5 taps, 2x up by 2:1", formats[$urandom_range(3, 0)], 12, 12, 17, 6,
                        64'h1_8000, 64'h8000, 64'h9_4000, 64'h9_4000, 32'h8000, 32'h2_0000, TAPS_5),
              '{15, 16}, '{4, 5});

    // Perspective with w = 1, shifted so that sx + 1/2 = x + 4.03125 and sy + 1/2 = y + 2.03125:
    // the first column and row sit just inside [4, 20) x [2, 10), column 16 and row 8 just past.
    run_edges(matrix_job("perspective just inside", formats[$urandom_range(3, 0)], 22, 12, 18, 10,
                         4 << 16, 2 << 16, 20 << 16, 10 << 16, 3.53125, 1.53125, 1'b1),
              '{16, 17}, '{8, 9});

    // sx + 1/2 = x + 3.96875 and sy + 1/2 = y + 1.96875 over [4, 20.75) x [2, 9.75)
    run_edges(matrix_job("perspective just outside", formats[$urandom_range(3, 0)], 22, 12, 19,
                         10, 4 << 16, 2 << 16, 64'h14_C000, 64'h9_C000, 3.46875, 1.46875, 1'b1),
              '{0, 17, 18}, '{0, 8, 9});

    // Affine positions are exact: sx + 1/2 = x + 4 meets both edges of [4, 20) exactly
    run_edges(matrix_job("affine on the edges", formats[$urandom_range(3, 0)], 22, 12, 17, 9,
                         4 << 16, 2 << 16, 20 << 16, 10 << 16, 3.5, 1.5, 1'b0),
              '{16}, '{8});

    // Mesh: sx + 1/2 = 0.75 x + 3 over [3, 14), exact at column 0; sy + 1/2 = y + 2.4375 over
    // [2.5, 10), just outside at row 0
    if (num_slots == MAX_SLOTS) begin
      real value[6] = '{0.75, 0.0, 2.625, 0.0, 1.0, 1.9375};
      afl_job job = matrix_job("mesh across the edges", formats[$urandom_range(3, 0)], 16, 12, 17,
                               10, 3 << 16, 64'h2_8000, 14 << 16, 10 << 16, 0.0, 0.0, 1'b0);
      job.slots[0].geo_mode = GEO_MESH;
      set_mesh(job.slots[0], 1, 1, 2, 1, value, 0.0);
      run_edges(job, '{15, 16}, '{0, 8, 9});
    end
  endtask
endclass
