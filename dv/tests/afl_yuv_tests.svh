// YUV source tests: every format packed by ffmpeg, partial 4:2:0 planes, checks and throughput

// Source planes of one YUV slot, packed by ffmpeg and checked against our own packing
class afl_yuv_planes;

  bit [9:0] format;
  int unsigned width;
  int unsigned height;
  int unsigned chroma_width;
  int unsigned chroma_height;
  int unsigned luma[];
  int unsigned u[];
  int unsigned v[];

  function new(bit [9:0] format, int unsigned width, int unsigned height);
    int unsigned top = (1 << afl_yuv_format::depth(format)) - 1;
    this.format = format;
    this.width = width;
    this.height = height;
    chroma_width = afl_yuv_format::chroma_width(format, width);
    chroma_height = afl_yuv_format::chroma_height(format, height);
    luma = new[width * height];
    u = new[chroma_width * chroma_height];
    v = new[chroma_width * chroma_height];
    foreach (luma[i]) luma[i] = $urandom_range(top, 0);
    foreach (u[i]) u[i] = $urandom_range(top, 0);
    foreach (v[i]) v[i] = $urandom_range(top, 0);
  endfunction

  // Our packing of a layout: planar or semi-planar, values where the format puts them
  function void pack_layout(bit [9:0] layout, ref bit [7:0] bytes[$]);
    int unsigned sample_bytes = afl_yuv_format::sample_bytes(layout);
    bytes.delete();
    foreach (luma[i]) put(bytes, afl_yuv_format::word(layout, luma[i], 16'h0000), sample_bytes);
    if (afl_yuv_format::planar(layout)) begin
      foreach (u[i]) put(bytes, afl_yuv_format::word(layout, u[i], 16'h0000), sample_bytes);
      foreach (v[i]) put(bytes, afl_yuv_format::word(layout, v[i], 16'h0000), sample_bytes);
    end else begin
      foreach (u[i]) begin
        put(bytes, afl_yuv_format::word(layout, u[i], 16'h0000), sample_bytes);
        put(bytes, afl_yuv_format::word(layout, v[i], 16'h0000), sample_bytes);
      end
    end
  endfunction

  static function void put(ref bit [7:0] bytes[$], input bit [15:0] word, input int unsigned count);
    bytes.push_back(word[7:0]);
    if (count == 2) bytes.push_back(word[15:8]);
  endfunction

  static function bit write_file(string path, ref bit [7:0] bytes[$]);
    int file = $fopen(path, "wb");
    if (file == 0) return 1'b0;
    foreach (bytes[i]) $fwrite(file, "%c", bytes[i]);
    $fclose(file);
    return 1'b1;
  endfunction

  static function void read_file(string path, ref bit [7:0] bytes[$]);
    int file = $fopen(path, "rb");
    int value;
    bytes.delete();
    if (file == 0) return;
    forever begin
      value = $fgetc(file);
      if (value < 0) break;
      bytes.push_back(8'(value));
    end
    $fclose(file);
  endfunction

  // ffmpeg repacks the other layout of the same depth and subsampling into this format
  function bit ffmpeg_pack(string stem, ref bit [7:0] packed_bytes[$], output string message);
    bit [9:0] other = afl_yuv_format::code(
        afl_yuv_format::depth(
            format
        ),
        !afl_yuv_format::planar(
            format
        ),
        afl_yuv_format::subsampling(
            format)
    );
    bit [7:0] input_bytes[$];
    bit [7:0] expected[$];
    string command;
    int status;
    pack_layout(other, input_bytes);
    if (!write_file({stem, ".in"}, input_bytes)) begin
      message = {"cannot write ", stem, ".in"};
      return 1'b0;
    end
    command = $sformatf(
        "ffmpeg -v error -y -f rawvideo -pix_fmt %s -s %0dx%0d -i %s.in -f rawvideo -pix_fmt %s %s.out",
        afl_yuv_format::ffmpeg_name(
            other
        ),
        width,
        height,
        stem,
        afl_yuv_format::ffmpeg_name(
            format
        ),
        stem
    );
    status = $system(command);
    if (status != 0) begin
      message = $sformatf("ffmpeg failed (%0d): %s", status, command);
      return 1'b0;
    end
    read_file({stem, ".out"}, packed_bytes);
    pack_layout(format, expected);
    if (packed_bytes.size() != expected.size()) begin
      message = $sformatf(
          "ffmpeg gave %0d bytes for %s, the layout has %0d",
          packed_bytes.size(),
          afl_yuv_format::ffmpeg_name(
              format
          ),
          expected.size()
      );
      return 1'b0;
    end
    foreach (expected[i])
    if (packed_bytes[i] != expected[i]) begin
      message = $sformatf(
          "ffmpeg's %s differs from the specification's layout at byte %0d: %02h, expected %02h",
          afl_yuv_format::ffmpeg_name(
              format
          ),
          i,
          packed_bytes[i],
          expected[i]
      );
      return 1'b0;
    end
    void'($system($sformatf("rm -f %s.in %s.out", stem, stem)));
    message = "";
    return 1'b1;
  endfunction

endclass

// Shared steps of the YUV tests
virtual class afl_yuv_test extends afl_color_test;

  int unsigned files = 0;

  function new(string name);
    super.new(name);
  endfunction

  // A YUV slot over an image of img_width x img_height, padded planes sized for ffmpeg
  function void make_yuv_layer(afl_job job, int unsigned index, bit [9:0] format,
                               int unsigned img_width, int unsigned img_height, int unsigned src_x,
                               int unsigned src_y, int unsigned dst_x, int unsigned dst_y,
                               int unsigned width, int unsigned height, int unsigned pad_x = 0,
                               int unsigned pad_y = 0);
    afl_slot_cfg slot;
    job.make_layer(index, format, img_width, img_height, src_x, src_y, dst_x, dst_y, width, height);
    slot = job.slots[index];
    // Pad to an even width: for odd widths ffmpeg 7.1's P010 output differed from the layout in the
    // last chroma column.
    slot.luma_wpad = (img_width + pad_x + 1) & ~1;
    slot.luma_hpad = img_height + pad_y;
    slot.chroma_wpad = afl_yuv_format::chroma_width(format, slot.luma_wpad);
    slot.chroma_hpad = afl_yuv_format::chroma_height(format, slot.luma_hpad);
  endfunction

  // BT.709 limited range YUV to RGB on codes: inputs V, Y, U
  static function void bt709(afl_slot_color color);
    real luma = 65536.0 / 56064.0;
    real chroma = 65536.0 / 57344.0;
    real rows[12] = '{
        1.5748 * chroma,
        luma,
        0.0,
        0.0,
        -0.4681 * chroma,
        luma,
        -0.1873 * chroma,
        0.0,
        0.0,
        luma,
        1.8556 * chroma,
        0.0
    };
    real y_offset = -4096.0 / 65536.0 * luma;
    afl_slot_color::set_matrix(color.fmt_mat, rows);
    color.fmt_mat[3]  = afl_color_math::to_s5_16(y_offset - 0.5 * 1.5748 * chroma);
    color.fmt_mat[7]  = afl_color_math::to_s5_16(y_offset + 0.5 * (0.4681 + 0.1873) * chroma);
    color.fmt_mat[11] = afl_color_math::to_s5_16(y_offset - 0.5 * 1.8556 * chroma);
    color.fmt_mat_en  = 1'b1;
  endfunction

  // Replaces the random planes of a placed and loaded YUV slot with ffmpeg's packing
  function void load_planes(afl_job job, int unsigned index);
    afl_slot_cfg slot = job.slots[index];
    afl_yuv_planes planes = new(slot.format, slot.luma_wpad, slot.luma_hpad);
    bit [7:0] bytes[$];
    string message;
    string directory = "build";
    int unsigned offset = 0;
    void'($value$plusargs("dump_dir=%s", directory));
    files++;
    if (!planes.ffmpeg_pack(
            $sformatf("%s/%s_%0d_%0d", directory, name, files, $urandom()), bytes, message
        )) begin
      afl_log::error(name, $sformatf("%s slot %0d: %s", job.name, index, message));
      return;
    end

    // ffmpeg's planes are tight; ours have a pitch
    for (int unsigned p = 0; p < slot.plane_count(); p++) begin
      int unsigned row_bytes = slot.plane_row_bytes(p);
      for (int unsigned y = 0; y < slot.plane_rows(p); y++) begin
        for (int unsigned x = 0; x < row_bytes; x++)
        sb.image.poke(afl_addr_t'(slot.plane_addr[p] + longint'(y) * slot.plane_pitch[p] + x),
                      bytes[offset+x]);
        offset += row_bytes;
      end
    end
  endfunction

  function void prepare_yuv(afl_job job, bit guards = 1'b1);
    prepare(job, guards);
    foreach (job.slots[s])
    if (job.slots[s].enable && afl_yuv_format::is_yuv(job.slots[s].format)) load_planes(job, s);
  endfunction

  task run_yuv_job(afl_job job);
    prepare_yuv(job);
    print_yuv(job);
    ring(job);
    finish_color_job(job);
    show_differences(job);
  endtask

  function void print_yuv(afl_job job);
    foreach (job.slots[s]) begin
      afl_slot_cfg slot = job.slots[s];
      if (!slot.enable || !afl_yuv_format::is_yuv(slot.format)) continue;
      afl_log::info(name, $sformatf(
                    "%s slot %0d: %s siting %0d/%0d lengths %0d/%0d override %0d clamp mode %0d 8-bit %0d pad mode %0d matrix %0d planes %010h %010h %010h pitches %0d %0d %0d",
                    job.name,
                    s,
                    afl_yuv_format::ffmpeg_name(
                        slot.format
                    ),
                    slot.yuv.siting_x,
                    slot.yuv.siting_y,
                    slot.yuv.length_x,
                    slot.yuv.length_y,
                    slot.yuv.coeff_override,
                    slot.yuv.output_clamp_mode,
                    slot.yuv.clamp_8bit,
                    slot.bit_pad_mode,
                    slot.color.fmt_mat_en,
                    slot.plane_addr[0],
                    slot.plane_addr[1],
                    slot.plane_addr[2],
                    slot.plane_pitch[0],
                    slot.plane_pitch[1],
                    slot.plane_pitch[2]
                    ));
    end
  endfunction

  // Random siting, lengths, coefficients, widening and clamps
  static function void random_upsampler(afl_slot_cfg slot);
    afl_slot_yuv yuv = slot.yuv;
    yuv.siting_x = 2'($urandom_range(2, 0));
    yuv.siting_y = 2'($urandom_range(2, 0));
    yuv.length_x = 2'($urandom_range(2, 1));
    yuv.length_y = 2'($urandom_range(2, 1));
    yuv.coeff_override = $urandom_range(2, 0) == 0;
    foreach (yuv.coeff[p, k]) yuv.coeff[p][k] = 16'($urandom());
    yuv.output_clamp_mode = $urandom_range(1, 0);
    yuv.clamp_8bit = $urandom_range(3, 0) == 0;
    slot.bit_pad_mode = 2'($urandom_range(2, 0));
  endfunction

endclass

// ----------------------------------------------------------------------
// Every YUV format, depth, siting and coefficient set, on random rectangles

class afl_yuv_formats_test extends afl_yuv_test;
  function new();
    super.new("yuv_formats");
    watchdog_cycles = 6000000;
  endfunction

  // An even corner for the subsampled axes of the format
  static function int unsigned even(int unsigned value, bit subsampled);
    return subsampled ? value & ~1 : value;
  endfunction

  function afl_job format_job(bit [9:0] format, int unsigned round);
    afl_job job = new_job($sformatf("%s round %0d", afl_yuv_format::ffmpeg_name(format), round));
    int unsigned variant = afl_yuv_format::subsampling(format);
    bit across = variant != YUV_444;
    bit down = variant == YUV_420;
    int unsigned img_width = $urandom_range(72, 9);
    int unsigned img_height = $urandom_range(40, 5);
    int unsigned src_x = even($urandom_range(img_width / 3, 0), across);
    int unsigned src_y = even($urandom_range(img_height / 3, 0), down);
    int unsigned width = even($urandom_range(img_width - src_x, 2), across);
    int unsigned height = even($urandom_range(img_height - src_y, 2), down);
    int unsigned out_format = $urandom_range(2, 0);
    job.out_width = 80;
    job.out_height = 44;
    job.out_format = out_format == 0 ? FMT_A2R10G10B10 : (out_format == 1 ? FMT_RGBA16F : FMT_A8B8G8R8);
    job.set_target(0, 0, job.out_width, job.out_height);
    job.round_mode   = 2'($urandom_range(2, 0));
    job.background_g = 16'h3400;
    make_yuv_layer(job, 0, format, img_width, img_height, src_x, src_y, even(
                   $urandom_range(8, 0), across), even($urandom_range(4, 0), down), width, height,
                   $urandom_range(40, 0), $urandom_range(3, 0));
    random_upsampler(job.slots[0]);
    if ($urandom_range(1, 0) && !$test$plusargs("no_matrix")) bt709(job.slots[0].color);
    job.slots[0].line_shape = 3'($urandom_range(3, 0));
    return job;
  endfunction

  virtual task run();
    int unsigned depths[4] = '{8, 10, 12, 16};
    for (int unsigned round = 0; round < 1; round++)
      foreach (depths[d])
        for (int unsigned planar = 0; planar < 2; planar++)
          for (int unsigned variant = 0; variant < 3; variant++)
            run_yuv_job(format_job(afl_yuv_format::code(depths[d], planar, variant), round));
  endtask
endclass

// ----------------------------------------------------------------------
// NV12 and P010 planes of odd size read up to their last partial chroma row,
// with guards on exactly the bytes the specification lets the block read

class afl_yuv_partial_420_test extends afl_yuv_test;
  function new();
    super.new("yuv_partial_420");
  endfunction

  // Row by row: from the row start to the end of the 32-byte word that holds the last padded byte
  function void add_row_guards(afl_job job);
    afl_slot_cfg slot = job.slots[0];
    job.add_descriptor_guard(env.mem);
    job.add_output_guards(env.mem);
    for (int unsigned p = 0; p < slot.plane_count(); p++)
    for (int unsigned y = 0; y < slot.plane_rows(p); y++) begin
      afl_addr_t row = afl_addr_t'(slot.plane_addr[p] + longint'(y) * slot.plane_pitch[p]);
      env.mem.add_guard($sformatf("%s plane %0d row %0d", job.name, p, y), row,
                        (slot.plane_row_bytes(p) + (row % 32) + 31) / 32 * 32 - (row % 32),
                        AFL_ACCESS_READ);
    end
  endfunction

  virtual task run();
    bit [9:0] formats[2] = '{10'd67, 10'd81};
    foreach (formats[f])
      for (int unsigned shape = 0; shape < 4; shape++) begin
        afl_job job = new_job(
            $sformatf("%s line shape %0d", afl_yuv_format::ffmpeg_name(formats[f]), shape)
        );
        afl_slot_cfg slot;
        job.out_width  = 70;
        job.out_height = 36;
        job.out_format = FMT_A2R10G10B10;
        job.set_target(0, 0, 70, 36);

        // 66x34 image in 68x35 padded luma, so the chroma planes end in a row of one luma row
        make_yuv_layer(job, 0, formats[f], 66, 34, 0, 0, 2, 0, 66, 34, 2, 1);
        slot = job.slots[0];
        slot.line_shape = 3'(shape);
        slot.yuv.length_x = 2'd2;
        slot.yuv.length_y = 2'd2;
        slot.yuv.siting_y = 2'd2;
        bt709(slot.color);
        job.place(heap);

        // pitches with 64 bytes of slack past the last read word, which nothing may read
        for (int unsigned p = 0; p < slot.plane_count(); p++) begin
          slot.plane_pitch[p] = 32'((slot.plane_row_bytes(p) + 31) / 32 * 32 + 64);
          slot.plane_addr[p]  = heap.alloc(longint'(slot.plane_pitch[p]) * slot.plane_rows(p));
        end
        job.load(sb.image);
        load_planes(job, 0);
        add_row_guards(job);
        job.print();
        print_yuv(job);
        ring(job);
        finish_color_job(job);
        show_differences(job);
      end
  endtask
endclass

// ----------------------------------------------------------------------
// The YUV configuration checks, each followed by a good job

class afl_yuv_config_errors_test extends afl_yuv_test;
  function new();
    super.new("yuv_config_errors");
  endfunction

  function afl_job base_job(string job_name, bit [9:0] format);
    afl_job job = new_job(job_name);
    job.out_width  = 40;
    job.out_height = 16;
    job.set_target(0, 0, 40, 16);
    make_yuv_layer(job, 0, format, 32, 12, 0, 0, 0, 0, 32, 12);
    return job;
  endfunction

  task run_case(string case_name, bit [9:0] format, bit [7:0] code);
    afl_job job = base_job(case_name, format);
    afl_slot_cfg slot = job.slots[0];
    job.place(heap);
    case (case_name)
      "4:2:0 odd source left": slot.src_left = 32'h1_0000;
      "4:2:0 odd source bottom": slot.src_bottom = 32'hB_0000;
      "4:2:0 odd destination top": begin
        slot.dst_top = 1;
        slot.dst_bottom = 13;
      end
      "4:2:2 odd source right": slot.src_right = 32'h1F_0000;
      "4:2:2 odd destination left": begin
        slot.dst_left  = 3;
        slot.dst_right = 35;
      end
      "chroma plane misaligned": slot.plane_addr[1] = afl_addr_t'(slot.plane_addr[1] + 16);
      "V plane pitch too small": slot.plane_pitch[2] = 32'd0;
      "chroma pad too small": slot.chroma_hpad = 5;
      "siting 3 across": slot.yuv.siting_x = 2'd3;
      "siting 3 down on 4:2:0": slot.yuv.siting_y = 2'd3;
      "chroma length 0": slot.yuv.length_x = 2'd0;
      "chroma length 3 down": slot.yuv.length_y = 2'd3;
      default: afl_log::error(name, {"unknown case ", case_name});
    endcase
    run_config_error(job, code, 1'b1, 3'd0, 1'b1);
    run_small_job({"after ", case_name});
  endtask

  virtual task run();
    bit [9:0] nv12 = 10'd67;
    bit [9:0] nv16 = 10'd63;
    bit [9:0] i422_10 = 10'd84;
    bit [9:0] i420_16 = 10'd125;
    afl_job job;
    run_case("4:2:0 odd source left", nv12, ERR_ODD_CORNER);
    run_case("4:2:0 odd source bottom", nv12, ERR_ODD_CORNER);
    run_case("4:2:0 odd destination top", i420_16, ERR_ODD_CORNER);
    run_case("4:2:2 odd source right", nv16, ERR_ODD_CORNER);
    run_case("4:2:2 odd destination left", i422_10, ERR_ODD_CORNER);
    run_case("chroma plane misaligned", nv12, ERR_ALIGNMENT);
    run_case("V plane pitch too small", i420_16, ERR_ALIGNMENT);
    run_case("chroma pad too small", nv12, ERR_IMAGE_SIZE);
    run_case("siting 3 across", nv16, ERR_RESERVED_ENUM);
    run_case("siting 3 down on 4:2:0", i420_16, ERR_RESERVED_ENUM);
    run_case("chroma length 0", nv12, ERR_RESERVED_ENUM);
    run_case("chroma length 3 down", i420_16, ERR_RESERVED_ENUM);

    // not errors: odd rows on 4:2:2, siting 3 and length 0 on axes that are not subsampled
    job = base_job("4:2:2 odd rows, vertical siting 3 and length 0", nv16);
    job.slots[0].src_top = 32'h1_0000;
    job.slots[0].dst_top = 1;
    job.slots[0].yuv.siting_y = 2'd3;
    job.slots[0].yuv.length_y = 2'd0;
    run_yuv_job(job);
    job = base_job("4:4:4 with siting 3 and length 0 on both axes", 10'd61);
    job.slots[0].src_left = 32'h1_0000;
    job.slots[0].dst_left = 1;
    job.slots[0].yuv.siting_x = 2'd3;
    job.slots[0].yuv.siting_y = 2'd3;
    job.slots[0].yuv.length_x = 2'd0;
    job.slots[0].yuv.length_y = 2'd3;
    run_yuv_job(job);
  endtask
endclass

// ----------------------------------------------------------------------
// Four overlapping NV12 layers at 1:1 and upscaled, 200-cycle latency, 25 % R stalls

class afl_yuv_perf_4layer_test extends afl_yuv_test;
  localparam int unsigned WIDTH = 512;
  localparam int unsigned HEIGHT = 256;
  localparam int unsigned LAYERS = 4;
  localparam real TARGET = 3.5;

  function new();
    super.new("yuv_perf_4layer");
    watchdog_cycles = 4000000;
  endfunction

  task measure(string label, int unsigned source_width, int unsigned source_height);
    afl_job job = new_job({"yuv_perf_4layer ", label});
    bit seen;
    longint unsigned cycles;
    real rate;
    job.out_width  = WIDTH;
    job.out_height = HEIGHT;
    job.out_format = FMT_A8R8G8B8;
    job.set_target(0, 0, WIDTH, HEIGHT);
    for (int unsigned s = 0; s < LAYERS; s++) begin
      make_yuv_layer(job, s, 10'd67, source_width, source_height, 0, 0, 0, 0, source_width,
                     source_height);
      job.slots[s].dst_right = 16'(WIDTH);
      job.slots[s].dst_bottom = 16'(HEIGHT);
      job.slots[s].step_x = 32'(source_width * 65536 / WIDTH);
      job.slots[s].step_y = 32'(source_height * 65536 / HEIGHT);
      job.slots[s].line_shape = 3'd3;
      bt709(job.slots[s].color);
      if (s > 0) begin
        job.source_over(s);
        job.slots[s].k1 = 16'hA000;
      end
    end
    prepare_yuv(job);
    env.apb.write_check(REG_IRQ_MASK, 32'h1E);
    ring(job);
    env.perf.start(job.name);
    env.wait_irq(report_timeout, seen);
    env.perf.stop(job.name);
    if (!seen) afl_log::error(name, "no completion interrupt");
    cycles = env.perf.cycles(job.name);
    rate   = cycles == 0 ? 0.0 : real'(LAYERS * WIDTH * HEIGHT) / real'(cycles);
    $display("RESULT yuv_pixel_layers_per_clock_%s %0.3f", label, rate);
    if (rate < TARGET)
      afl_log::error(
          name, $sformatf(
          "%s: %0.3f pixel-layers per clock, below the target of %0.1f", label, rate, TARGET));
    env.apb.write_check(REG_IRQ_MASK, 32'h0);
    finish_color_job(job);
  endtask

  virtual task run();
    env.mem.rd_latency = 200;
    env.mem.rvalid_hold_pct = 25;
    measure("1to1", WIDTH, HEIGHT);
    measure("upscale", WIDTH / 2, HEIGHT / 2);
  endtask
endclass
