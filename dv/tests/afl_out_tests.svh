// Output side: every output format with flips and transpose, stochastic rounding, partial
// beats, YUV planes read back by ffmpeg, and write arbiter weights

virtual class afl_out_test extends afl_yuv_test;

  function new(string name);
    super.new(name);
    watchdog_cycles = 8000000;
  endfunction

  // The RGB formats, then every YUV code by depth, layout and subsampling
  static function void output_formats(ref bit [9:0] formats[$]);
    bit [9:0] rgb[6] = '{
        FMT_A8B8G8R8,
        FMT_A8R8G8B8,
        FMT_B8G8R8A8,
        FMT_R8G8B8A8,
        FMT_A2R10G10B10,
        FMT_RGBA16F
    };
    int unsigned depths[4] = '{8, 10, 12, 16};
    formats.delete();
    foreach (rgb[i]) formats.push_back(rgb[i]);
    foreach (depths[d])
    for (int unsigned planar = 0; planar < 2; planar++)
    for (int unsigned variant = 0; variant < 3; variant++)
    formats.push_back(afl_yuv_format::code(depths[d], 1'(planar), variant));
  endfunction

  static function string format_name(bit [9:0] format);
    if (afl_yuv_format::is_yuv(format)) return afl_yuv_format::ffmpeg_name(format);
    return $sformatf("format %0d", format);
  endfunction

  // Composition rectangle of a memory rectangle: undo the flips, then the transpose
  static function void from_memory(afl_job job, int unsigned memory_left, int unsigned memory_top,
                                   int unsigned memory_right, int unsigned memory_bottom,
                                   output int unsigned left, output int unsigned top,
                                   output int unsigned right, output int unsigned bottom);
    int unsigned width;
    int unsigned height;
    afl_out_layout::memory_size(job, width, height);
    if (job.out_flip_x) begin
      int unsigned first = width - memory_right;
      memory_right = width - memory_left;
      memory_left  = first;
    end
    if (job.out_flip_y) begin
      int unsigned first = height - memory_bottom;
      memory_bottom = height - memory_top;
      memory_top = first;
    end
    left = job.out_transpose ? memory_top : memory_left;
    right = job.out_transpose ? memory_bottom : memory_right;
    top = job.out_transpose ? memory_left : memory_top;
    bottom = job.out_transpose ? memory_right : memory_bottom;
  endfunction

  // Output of width x height in memory, with random siting, seed, rounding, fill and background
  function void set_output(afl_job job, bit [9:0] format, int unsigned width, int unsigned height,
                           bit flip_x, bit flip_y, bit transpose);
    bit whole_alpha = format_is_argb8(format) || format == FMT_RGBA16F;
    bit [2:0] fills[4] = '{FILL_OPAQUE, FILL_BACKGROUND, FILL_COMPOSITED, FILL_SOURCE_ALPHA};
    job.out_format = format;
    job.out_flip_x = flip_x;
    job.out_flip_y = flip_y;
    job.out_transpose = transpose;
    job.out_width = transpose ? height : width;
    job.out_height = transpose ? width : height;
    job.out_siting_x = 2'($urandom_range(2, 0));
    job.out_siting_y = 2'($urandom_range(2, 0));
    job.out_seed = 16'($urandom());
    job.round_mode = 2'($urandom_range(3, 0));
    job.out_fp16_mode = 2'($urandom_range(2, 0));
    job.alpha_fill_mode = fills[$urandom_range(3, 0)];
    if (whole_alpha && $urandom_range(4, 0) == 0) job.alpha_fill_mode = FILL_DESTINATION;
    job.background_a = 16'($urandom());
    job.background_r = job.random_half();
    job.background_g = job.random_half();
    job.background_b = job.random_half();
    job.set_target(0, 0, job.out_width, job.out_height);
    job.tag = $urandom();

    // padded planes a little larger than the image
    if (afl_yuv_format::is_yuv(format)) begin
      job.out_luma_wpad   = width + $urandom_range(6, 0);
      job.out_luma_hpad   = height + $urandom_range(2, 0);
      job.out_chroma_wpad = afl_yuv_format::chroma_width(format, width) + $urandom_range(3, 0);
      job.out_chroma_hpad = afl_yuv_format::chroma_height(format, height) + $urandom_range(2, 0);
    end
  endfunction

  // [low, high) inside [0, size); with `paired` both ends are even, so an odd
  // size leaves the last position out
  static function void random_span(int unsigned size, bit paired, output int unsigned low,
                                   output int unsigned high);
    if (!paired) begin
      low  = $urandom_range(size - 1, 0);
      high = $urandom_range(size, low + 1);
      return;
    end
    low  = 2 * $urandom_range(size / 2 - 1, 0);
    high = 2 * $urandom_range(size / 2, low / 2 + 1);
  endfunction

  // The largest target with even memory edges on the subsampled axes
  function void even_target(afl_job job);
    int unsigned width;
    int unsigned height;
    int unsigned box[4];
    afl_out_layout::memory_size(job, width, height);
    if (afl_out_layout::across(job)) width &= ~1;
    if (afl_out_layout::down(job)) height &= ~1;
    from_memory(job, 0, 0, width, height, box[0], box[1], box[2], box[3]);
    job.set_target(box[0], box[1], box[2], box[3]);
  endfunction

  // Target and now and then a sub-frame, drawn in memory coordinates
  function void random_target(afl_job job, bit subframe);
    int unsigned width;
    int unsigned height;
    int unsigned memory[4];
    int unsigned inner[4];
    int unsigned box[4];
    afl_out_layout::memory_size(job, width, height);
    random_span(width, afl_out_layout::across(job), memory[0], memory[2]);
    random_span(height, afl_out_layout::down(job), memory[1], memory[3]);
    from_memory(job, memory[0], memory[1], memory[2], memory[3], box[0], box[1], box[2], box[3]);
    job.set_target(box[0], box[1], box[2], box[3]);
    job.subframe_en = subframe;
    if (!subframe) return;

    // inner spans keep their parity because the outer corners are even
    random_span(memory[2] - memory[0], afl_out_layout::across(job), inner[0], inner[2]);
    random_span(memory[3] - memory[1], afl_out_layout::down(job), inner[1], inner[3]);
    from_memory(job, memory[0] + inner[0], memory[1] + inner[1], memory[0] + inner[2],
                memory[1] + inner[3], box[0], box[1], box[2], box[3]);
    job.subframe_left = 16'(box[0]);
    job.subframe_top = 16'(box[1]);
    job.subframe_right = 16'(box[2]);
    job.subframe_bottom = 16'(box[3]);
  endfunction

  // A 1:1 layer over a random destination, its source turned by the slot's flips and transpose
  function void random_layer(afl_job job, int unsigned index, bit flip_x, bit flip_y,
                             bit transpose);
    afl_slot_cfg slot;
    int unsigned left;
    int unsigned top;
    int unsigned right;
    int unsigned bottom;
    int unsigned across;
    int unsigned down;
    int unsigned src_x = $urandom_range(4, 0);
    int unsigned src_y = $urandom_range(3, 0);
    job.random_rect(job.out_width, job.out_height, left, top, right, bottom);
    if ($urandom_range(2, 0) == 0) begin
      left = 0;
      top = 0;
      right = job.out_width;
      bottom = job.out_height;
    end
    across = transpose ? bottom - top : right - left;
    down   = transpose ? right - left : bottom - top;
    job.make_layer(index, job.random_format(), src_x + across + $urandom_range(3, 0),
                   src_y + down + $urandom_range(2, 0), src_x, src_y, left, top, right - left,
                   bottom - top);
    slot = job.slots[index];
    slot.src_right = (src_x + across) << 16;
    slot.src_bottom = (src_y + down) << 16;
    slot.flip_x = flip_x;
    slot.flip_y = flip_y;
    slot.transpose = transpose;
    slot.luma_wpad = slot.img_width + $urandom_range(8, 0);
    slot.luma_hpad = slot.img_height + $urandom_range(2, 0);
    slot.chroma_wpad = slot.luma_wpad;
    slot.chroma_hpad = slot.luma_hpad;
    slot.line_shape = 3'($urandom_range(3, 0));
    if (index != 0) begin
      job.source_over(index);
      slot.k1 = 16'($urandom_range(16'hFFFF, 16'h4000));
    end
  endfunction

  function void print_output(afl_job job);
    int unsigned box[4];
    afl_out_layout::memory_box(job, box[0], box[1], box[2], box[3]);
    afl_log::info(name, $sformatf(
                  "%s: %s flips %0d/%0d transpose %0d, memory box [%0d, %0d) x [%0d, %0d), siting %0d/%0d, round %0d seed %04h, weights %0d/%0d/%0d, planes %010h %010h %010h pitches %0d %0d %0d",
                  job.name,
                  format_name(
                      job.out_format
                  ),
                  job.out_flip_x,
                  job.out_flip_y,
                  job.out_transpose,
                  box[0],
                  box[2],
                  box[1],
                  box[3],
                  job.out_siting_x,
                  job.out_siting_y,
                  job.round_mode,
                  job.out_seed,
                  job.weight_out,
                  job.weight_tnr,
                  job.weight_alpha,
                  job.out_addr,
                  job.out_chroma_addr[0],
                  job.out_chroma_addr[1],
                  job.out_pitch,
                  job.out_chroma_pitch[0],
                  job.out_chroma_pitch[1]
                  ));
  endfunction

  // First samples that differ, by plane, memory column and row
  function void show_output_differences(afl_job job, int unsigned limit = 6);
    int unsigned box[4];
    int unsigned shown = 0;
    afl_out_layout::memory_box(job, box[0], box[1], box[2], box[3]);
    if (box[2] <= box[0] || box[3] <= box[1]) return;
    for (int unsigned p = 0; p < afl_out_layout::plane_count(job); p++) begin
      int unsigned plane_box[4] = box;
      int unsigned size = afl_out_layout::sample_size(job, p);
      if (p != 0)
        afl_out_layout::chroma_box(job, box[0], box[1], box[2], box[3], plane_box[0], plane_box[1],
                                   plane_box[2], plane_box[3]);
      for (int unsigned row = plane_box[1]; row < plane_box[3] && shown < limit; row++)
      for (
          int unsigned column = plane_box[0]; column < plane_box[2] && shown < limit; column++
      ) begin
        afl_addr_t address = afl_out_layout::sample_address(job, p, column, row);
        string seen = "";
        string expected = "";
        bit differs = 1'b0;
        for (int i = int'(size) - 1; i >= 0; i--) begin
          bit [7:0] memory_byte = env.mem.peek(afl_addr_t'(address + i));
          bit [7:0] model_byte = sb.image.read(afl_addr_t'(address + i));
          seen = {seen, $sformatf("%02h", memory_byte)};
          expected = {expected, $sformatf("%02h", model_byte)};
          differs |= memory_byte != model_byte;
        end
        if (!differs) continue;
        shown++;
        afl_log::info(name, $sformatf(
                      "%s: plane %0d column %0d row %0d (memory coordinates) holds %s, model %s",
                      job.name,
                      p,
                      column,
                      row,
                      seen,
                      expected
                      ));
      end
    end
  endfunction

  // A failed job's bytes become the next job's starting point, so that each
  // job is judged on its own writes
  function void take_memory();
    env.mem.snapshot(sb.image.expected);
  endfunction

  task run_output_job(afl_job job);
    take_memory();
    prepare(job);
    print_output(job);
    ring(job);
    finish_color_job(job);
    show_output_differences(job);
  endtask

  // One or two layers with their own input flips and transpose
  function afl_job random_output_job(string job_name, bit [9:0] format, int unsigned max_width,
                                     int unsigned max_height);
    afl_job job = new_job(job_name);
    bit across = afl_yuv_format::is_yuv(format) && afl_yuv_format::subsampling(format) != YUV_444;
    bit down = afl_yuv_format::is_yuv(format) && afl_yuv_format::subsampling(format) == YUV_420;
    int unsigned width = $urandom_range(max_width, 6);
    int unsigned height = $urandom_range(max_height, 4);
    int unsigned layers = $urandom_range(2, 1);
    if (across) width &= ~1;
    if (down) height &= ~1;
    set_output(job, format, width, height, 1'($urandom()), 1'($urandom()), 1'($urandom()));
    random_target(job, $urandom_range(3, 0) == 0);
    for (int unsigned s = 0; s < layers; s++)
    random_layer(job, s, 1'($urandom()), 1'($urandom()), 1'($urandom()));
    job.alpha_fill_slot = 4'd0;
    return job;
  endfunction

endclass

// ----------------------------------------------------------------------
// Every output format and depth on random targets, flips and transpose

class afl_out_formats_test extends afl_out_test;
  function new();
    super.new("out_formats");
  endfunction

  // Chroma of a 2x2 luma block at every siting, planar 8-bit and semi-planar 10-bit
  function void check_downsampling();
    int unsigned sitings[5][2] = '{'{0, 0}, '{1, 1}, '{2, 2}, '{1, 0}, '{0, 2}};
    int unsigned expected[5][2] = '{'{10, 100}, '{26, 102}, '{41, 104}, '{16, 101}, '{30, 102}};
    int unsigned u[4] = '{10, 21, 30, 41};
    int unsigned v[4] = '{100, 101, 102, 104};
    afl_yuv_codes_t grid[int];
    afl_byte_map_t written;
    afl_job job = new_job("downsampling");
    job.out_width  = 2;
    job.out_height = 2;
    job.set_target(0, 0, 2, 2);
    job.out_addr = 40'h1000;
    job.out_pitch = 32;
    job.out_chroma_addr = '{40'h2000, 40'h3000};
    job.out_chroma_pitch = '{32, 32};
    for (int unsigned i = 0; i < 4; i++) grid[(i/2)*65536+i%2] = '{v[i], 7 * i, u[i]};
    foreach (sitings[k]) begin
      for (int unsigned planar = 0; planar < 2; planar++) begin
        int unsigned seen[2];
        job.out_format   = planar ? 10'd72 : 10'd81;
        job.out_siting_x = 2'(sitings[k][0]);
        job.out_siting_y = 2'(sitings[k][1]);
        written.delete();
        afl_out_layout::write_yuv(job, grid, written);
        if (planar) seen = '{written[40'h2000], written[40'h3000]};
        else
          seen = '{
              {written[40'h2001], written[40'h2000]} >> 6,
              {written[40'h2003], written[40'h2002]} >> 6
          };
        afl_log::check(
            seen[0] == expected[k][0] && seen[1] == expected[k][1] &&
                       written.size() == (planar ? 6 : 12),
            name, $sformatf(
            "model: siting %0d/%0d of %s gives U %0d V %0d in %0d bytes, expected U %0d V %0d",
            sitings[k][0],
            sitings[k][1],
            format_name(
                job.out_format
            ),
            seen[0],
            seen[1],
            written.size(),
            expected[k][0],
            expected[k][1]
            ));
      end
    end
  endfunction

  virtual task run();
    bit [9:0] formats[$];
    check_downsampling();
    output_formats(formats);
    foreach (formats[i])
      run_output_job(random_output_job(format_name(formats[i]), formats[i], 70, 36));
  endtask
endclass

// Transpose with flips on both sides: every input flip against every output flip

class afl_out_flip_transpose_test extends afl_out_test;
  function new();
    super.new("out_flip_transpose");
  endfunction

  virtual task run();
    bit [9:0] formats[8] = '{
        FMT_A8R8G8B8,
        FMT_A2R10G10B10,
        FMT_RGBA16F,
        10'd67,
        10'd81,
        10'd70,
        10'd126,
        10'd117
    };
    for (int unsigned flips = 0; flips < 16; flips++) begin
      bit [9:0] format = formats[(2*flips+flips/4)%8];
      afl_job job = new_job(
          $sformatf(
              "%s, input flips %0d, output flips %0d", format_name(format), flips % 4, flips / 4)
      );
      set_output(job, format, 40, 24, flips[2], flips[3], 1'b1);
      if (flips % 3 == 0) random_target(job, 1'b0);
      random_layer(job, 0, flips[0], flips[1], 1'b1);
      job.alpha_fill_slot = 4'd0;
      run_output_job(job);
    end
  endtask
endclass

// ----------------------------------------------------------------------
// Stochastic rounding: bit-exact against the model for several seeds, and
// the same job under a second seed must give other codes

class afl_out_stochastic_test extends afl_out_test;
  int unsigned jobs_differing = 0;

  function new();
    super.new("out_stochastic");
  endfunction

  // The job again under another seed, on the same surfaces
  task rerun_with_seed(afl_job job, bit [15:0] seed);
    bit [7:0] descriptor[];
    take_memory();
    job.out_seed = seed;
    job.tag = $urandom();
    job.pack(descriptor);
    foreach (descriptor[i]) sb.image.poke(afl_addr_t'(job.desc_addr + i), descriptor[i]);
    print_output(job);
    ring(job);
    finish_color_job(job);
    show_output_differences(job);
  endtask

  // The hash and the rounding on values worked out by hand
  function void check_examples();
    int unsigned hashes[4][5] = '{
        '{16'h0000, 0, 0, 0, 16'h2DC7},
        '{16'h1234, 5, 7, 1, 16'hA1C8},
        '{16'hFFFF, 16383, 16383, 3, 16'h5F9B},
        '{16'hA5A5, 100, 37, 2, 16'hBC7A}
    };
    int unsigned codes[5][4] = '{
        '{32767, 8, 16'h8000, 127},
        '{32767, 8, 16'h8080, 128},
        '{40000, 12, 16'h1234, 2499},
        '{65535, 16, 16'hFFFF, 65535},
        '{0, 10, 16'hFFFF, 0}
    };
    int unsigned halves[5][4] = '{
        '{16'h3800, 8, 16'h8000, 128},
        '{16'h3800, 8, 16'h7FFF, 127},
        '{16'h3BFF, 10, 16'h7F00, 1022},
        '{16'h3BFF, 10, 16'h8000, 1023},
        '{16'h03FF, 16, 16'hFFFF, 4}
    };
    foreach (hashes[i])
    afl_log::check(afl_out_layout::noise(16'(hashes[i][0]), hashes[i][1], hashes[i][2], hashes[i][3]
                   ) == hashes[i][4], name, $sformatf("model: noise of example %0d", i));
    foreach (codes[i])
    afl_log::check(afl_out_layout::stochastic_code(codes[i][0], codes[i][1], 16'(codes[i][2])
                   ) == codes[i][3], name, $sformatf("model: stochastic code of example %0d", i));
    foreach (halves[i])
    afl_log::check(afl_out_layout::stochastic_half(
                   16'(halves[i][0]), halves[i][1], 16'(halves[i][2])) == halves[i][3], name,
                   $sformatf("model: stochastic FP16 example %0d", i));
  endfunction

  virtual task run();
    bit [9:0] formats[8] = '{
        FMT_A8R8G8B8,
        FMT_A2R10G10B10,
        10'd67,
        10'd81,
        10'd103,
        10'd126,
        10'd117,
        10'd84
    };
    check_examples();
    foreach (formats[i]) begin
      afl_job job = random_output_job(
          $sformatf("%s stochastic", format_name(formats[i])), formats[i], 48, 24
      );
      afl_byte_map_t first;
      afl_addr_t address;
      int unsigned differ = 0;
      job.round_mode = 2'd3;

      // odd jobs round codes from the OETF, even ones FP16 values
      if (i % 2 == 1) begin
        afl_color_stim::random_output(job);
        job.color.oetf_en = 1'b1;
        job.color.source  = $urandom_range(1, 0) ? OUTHUB_OETF : OUTHUB_OCSC1;
      end
      run_output_job(job);

      sb.predict(job, first);
      if (first.first(address)) begin
        do first[address] = env.mem.peek(address); while (first.next(address));
      end
      rerun_with_seed(job, job.out_seed ^ 16'(1 << $urandom_range(15, 0)));
      if (first.first(address)) begin
        do differ += env.mem.peek(address) != first[address]; while (first.next(address));
      end
      // A job whose every q is a whole number (a 16-bit code, a saturated value)
      // gives the same bytes under any seed, so only the test as a whole must differ
      if (differ != 0) jobs_differing++;
      afl_log::info(
          name, $sformatf(
          "%s: %0d of %0d bytes differ between the two seeds", job.name, differ, first.size()));
    end
    afl_log::check(jobs_differing >= 2, name, $sformatf(
                   "only %0d jobs changed with the seed", jobs_differing));
  endtask
endclass

// ----------------------------------------------------------------------
// Odd sizes, odd corners where the format allows them, pitches and plane
// bases that put rows at every offset of a 4 KB page

class afl_out_partial_test extends afl_out_test;
  function new();
    super.new("out_partial");
  endfunction

  // Planes moved to a random 32-byte offset in a page, pitches an odd number of 32-byte words
  function void replace_planes(afl_job job);
    for (int unsigned p = 0; p < afl_out_layout::plane_count(job); p++) begin
      int unsigned tight = afl_out_layout::tight_pitch(job, p);
      bit [31:0] pitch = 32'(tight + ((tight / 32) % 2 == 0 ? 32 : 0) + 64 * $urandom_range(1, 0));
      afl_addr_t address = afl_addr_t'(heap.alloc(
          longint'(pitch) * afl_out_layout::padded_height(job, p) + 4096
      ) + 32 * $urandom_range(
          127, 0
      ));
      if ($urandom_range(2, 0) == 0) pitch = tight;
      if (p == 0) begin
        job.out_addr  = address;
        job.out_pitch = pitch;
      end else begin
        job.out_chroma_addr[p-1]  = address;
        job.out_chroma_pitch[p-1] = pitch;
      end
    end
  endfunction

  task run_partial_job(afl_job job);
    take_memory();
    job.place(heap);
    replace_planes(job);
    job.load(sb.image);
    job.add_guards(env.mem);
    job.print();
    print_output(job);
    ring(job);
    finish_color_job(job);
    show_output_differences(job);
  endtask

  virtual task run();
    bit [9:0] formats[$];
    int unsigned count;
    int unsigned index = 0;
    output_formats(formats);
    count = formats.size() + 2 * ((formats.size() + 4) / 5);
    foreach (formats[i]) begin
      afl_job job = new_job($sformatf("%s partial", format_name(formats[i])));
      int unsigned width = $urandom_range(33, 1) * 2 + 1;
      int unsigned height = $urandom_range(17, 1) * 2 + 1;
      if (!take_case(index++, count)) continue;
      set_output(job, formats[i], width, height, 1'($urandom()), 1'($urandom()), 1'($urandom()));
      case (i % 3)
        0: random_target(job, 1'b0);
        1: random_target(job, 1'b1);
        default: even_target(job);
      endcase
      random_layer(job, 0, 1'($urandom()), 1'($urandom()), 1'($urandom()));
      job.alpha_fill_slot = 4'd0;
      run_partial_job(job);
    end

    // one-column and one-row targets in memory
    foreach (formats[i]) begin
      if (i % 5 != 0) continue;
      for (int unsigned flat = 0; flat < 2; flat++) begin
        afl_job job = new_job(
            $sformatf("%s %s", format_name(formats[i]), flat ? "one row" : "one column")
        );
        int unsigned box[4];
        if (!take_case(index++, count)) continue;
        set_output(job, formats[i], 37, 9, 1'($urandom()), 1'($urandom()), 1'($urandom()));
        if (flat && afl_out_layout::down(job))
          from_memory(job, 4, 6, 30, 8, box[0], box[1], box[2], box[3]);
        else if (flat) from_memory(job, 4, 5, 30, 6, box[0], box[1], box[2], box[3]);
        else if (afl_out_layout::across(job))
          from_memory(job, 34, 0, 36, 8, box[0], box[1], box[2], box[3]);
        else from_memory(job, 11, 0, 12, 9, box[0], box[1], box[2], box[3]);
        job.set_target(box[0], box[1], box[2], box[3]);
        random_layer(job, 0, 1'($urandom()), 1'($urandom()), 1'($urandom()));
        job.alpha_fill_slot = 4'd0;
        run_partial_job(job);
      end
    end
  endtask
endclass

// ----------------------------------------------------------------------
// YUV outputs read back by ffmpeg into 16-bit planar samples

class afl_out_yuv_ffmpeg_test extends afl_out_test;
  function new();
    super.new("out_yuv_ffmpeg");
  endfunction

  // The planes as written, without their pitch
  function void dump_planes(afl_job job, ref bit [7:0] bytes[$]);
    bytes.delete();
    for (int unsigned p = 0; p < afl_out_layout::plane_count(job); p++) begin
      int unsigned row_bytes = afl_out_layout::plane_width(
          job, p
      ) * afl_out_layout::sample_size(
          job, p
      );
      for (int unsigned row = 0; row < afl_out_layout::plane_height(job, p); row++)
      for (int unsigned i = 0; i < row_bytes; i++)
      bytes.push_back(env.mem.peek(afl_addr_t'(afl_out_layout::sample_address(job, p, 0, row) + i)
                      ));
    end
  endfunction

  // The model's n-bit code of component 0 (Y), 1 (U) or 2 (V) at a sample of its plane
  function int unsigned model_code(afl_job job, int unsigned component, int unsigned column,
                                   int unsigned row);
    bit planar = afl_yuv_format::planar(job.out_format);
    int unsigned plane = component == 0 ? 0 : (planar ? component : 1);
    int unsigned bytes = afl_yuv_format::sample_bytes(job.out_format);
    afl_addr_t address = afl_out_layout::sample_address(job, plane, column, row);
    if (!planar && component == 2) address = afl_addr_t'(address + bytes);
    return afl_yuv_format::value(
        job.out_format,
        {
          bytes == 2 ? sb.image.read(afl_addr_t'(address + 1)) : 8'h00, sb.image.read(address)
        }
    );
  endfunction

  task check_with_ffmpeg(afl_job job);
    string directory = "build";
    string stem;
    string target = afl_yuv_format::subsampling(
        job.out_format
    ) == YUV_444 ? "yuv444p16le" : (afl_yuv_format::subsampling(
        job.out_format
    ) == YUV_422 ? "yuv422p16le" : "yuv420p16le");
    string command;
    bit [7:0] bytes[$];
    bit [7:0] unpacked[$];
    int unsigned width;
    int unsigned height;
    int unsigned depth = afl_yuv_format::depth(job.out_format);
    int unsigned offset = 0;
    int unsigned mismatches = 0;
    int unsigned expected_size = 0;
    void'($value$plusargs("dump_dir=%s", directory));
    files++;
    stem = $sformatf("%s/%s_%0d_%0d", directory, name, files, $urandom());
    afl_out_layout::memory_size(job, width, height);
    dump_planes(job, bytes);
    if (!afl_yuv_planes::write_file({stem, ".out"}, bytes)) begin
      afl_log::error(name, {"cannot write ", stem, ".out"});
      return;
    end
    command = $sformatf(
        "ffmpeg -v error -y -f rawvideo -pix_fmt %s -s %0dx%0d -i %s.out -f rawvideo -pix_fmt %s %s.p16",
        afl_yuv_format::ffmpeg_name(
            job.out_format
        ),
        width,
        height,
        stem,
        target,
        stem
    );
    if ($system(command) != 0) begin
      afl_log::error(name, {"ffmpeg failed: ", command});
      return;
    end
    afl_yuv_planes::read_file({stem, ".p16"}, unpacked);
    for (int unsigned component = 0; component < 3; component++)
      expected_size += 2 * afl_out_layout::plane_width(
          job, component == 0 ? 0 : 1
      ) * afl_out_layout::plane_height(
          job, component == 0 ? 0 : 1
      );
    if (unpacked.size() != expected_size) begin
      afl_log::error(name, $sformatf(
                     "%s: ffmpeg gave %0d bytes of %s, expected %0d",
                     job.name,
                     unpacked.size(),
                     target,
                     expected_size
                     ));
      return;
    end

    // ffmpeg widens by a shift, so the top n bits hold the sample
    for (int unsigned component = 0; component < 3; component++) begin
      int unsigned plane = component == 0 ? 0 : 1;
      for (int unsigned row = 0; row < afl_out_layout::plane_height(job, plane); row++)
      for (
          int unsigned column = 0; column < afl_out_layout::plane_width(job, plane); column++
      ) begin
        bit [15:0] sample = {unpacked[offset+1], unpacked[offset]};
        int unsigned code = model_code(job, component, column, row);
        offset += 2;
        if (int'(sample >> (16 - depth)) == code) continue;
        mismatches++;
        if (mismatches <= 6)
          afl_log::info(name, $sformatf(
                        "%s: ffmpeg reads component %0d at (%0d, %0d) as %04h, the model's code is %0d",
                        job.name,
                        component,
                        column,
                        row,
                        sample,
                        code
                        ));
      end
    end
    if (mismatches != 0)
      afl_log::error(
          name, $sformatf(
          "%s: %0d samples read by ffmpeg as %s differ from the model", job.name, mismatches, target
          ));
    else
      afl_log::info(name, $sformatf(
                    "%s: ffmpeg's %s of the output matches the model", job.name, target));
    void'($system($sformatf("rm -f %s.out %s.p16", stem, stem)));
  endtask

  virtual task run();
    bit [9:0] formats[$];
    int unsigned count = 0;
    int unsigned index = 0;
    output_formats(formats);
    foreach (formats[i]) if (afl_yuv_format::is_yuv(formats[i])) count++;
    foreach (formats[i]) begin
      afl_job job;
      if (!afl_yuv_format::is_yuv(formats[i])) continue;
      if (!take_case(index++, count)) continue;
      job = new_job($sformatf("%s for ffmpeg", format_name(formats[i])));
      set_output(job, formats[i], 2 * $urandom_range(20, 4), 2 * $urandom_range(12, 3),
                 1'($urandom()), 1'($urandom()), 1'($urandom()));
      random_layer(job, 0, 1'($urandom()), 1'($urandom()), 1'($urandom()));
      job.alpha_fill_slot = 4'd0;
      run_output_job(job);
      check_with_ffmpeg(job);
    end
  endtask
endclass

// ----------------------------------------------------------------------
// Write arbiter weights: TNR chains under random weights, 0 included, with
// the apron reads watched against the B responses of the apron writes

class afl_out_write_weights_test extends afl_tnr_model_test;

  // Write bursts by address: first cycle of awvalid, and of the B handshake
  longint unsigned aw_start[$];
  longint unsigned aw_accepted[$];
  longint unsigned releases[$];
  int unsigned releases_seen = 0;
  afl_addr_t aw_first[$];
  afl_addr_t aw_last[$];
  longint unsigned b_cycle[$];
  int unsigned apron_reads = 0;
  int unsigned order_errors = 0;
  bit [2:0] weights[3];

  function new();
    super.new("out_write_weights");
    watchdog_cycles = 8000000;
  endfunction

  virtual function void adjust_job(afl_job job, int unsigned frame);
    job.out_seed = 16'($urandom());
    job.weight_out = weights[0];
    job.weight_tnr = weights[1];
    job.weight_alpha = weights[2];
    afl_log::info(
        name, $sformatf(
        "%s: weights out %0d, TNR %0d, alpha %0d", job.name, weights[0], weights[1], weights[2]));
  endfunction

  // Jobs in order, each with the index of its first write burst
  afl_job jobs[$];
  afl_tnr_cfg surfaces[$];
  int unsigned first_burst[$];

  virtual function void placed(afl_job job, afl_tnr_cfg cfg);
    if (jobs.size() != 0) report_grants(jobs.size() - 1, aw_start.size());
    jobs.push_back(job);
    surfaces.push_back(cfg);
    first_burst.push_back(aw_start.size());
  endfunction

  // Client of a write burst: 0 output, 1 TNR frame and apron, 2 alpha
  function int client(int unsigned index, afl_addr_t address);
    afl_job job = jobs[index];
    afl_tnr_cfg cfg = surfaces[index];
    if (address >= job.out_addr && address < job.out_addr + longint'(job.out_pitch) * job.out_height)
      return 0;
    if (address >= cfg.alpha_addr && address < cfg.alpha_addr + longint'(cfg.alpha_pitch) * job.out_height)
      return 2;
    return 1;
  endfunction

  // Runs of grants after each long AW stall, as seen on AW. The bus does not
  // show which clients have a burst ready, and after a stall the TNR and alpha
  // clients can have none for a while, so a long run or a skipped client is not
  // an error here. The share and order rules are asserted on the arbiter's own
  // requests by its bound checker, which runs in every job of this test.
  function void report_grants(int unsigned index, int unsigned last);
    afl_job job = jobs[index];
    int unsigned limit[3];
    int unsigned histogram[3][int unsigned];
    int unsigned long_runs = 0;
    limit = '{job.weight_out + 1, job.weight_tnr + 1, job.weight_alpha + 1};
    foreach (releases[r]) begin
      int unsigned start = last;
      int owner[3];
      int unsigned length[3];
      int unsigned run = 0;
      for (int unsigned i = first_burst[index]; i < last; i++)
      if (aw_accepted[i] >= releases[r]) begin
        start = i;
        break;
      end
      if (start + 30 > last) continue;
      owner  = '{-1, -1, -1};
      length = '{0, 0, 0};
      for (int unsigned i = start; i < last && run < 3; i++) begin
        int current = client(index, aw_first[i]);
        if (owner[run] >= 0 && current != owner[run]) run++;
        if (run == 3) break;
        owner[run] = current;
        length[run]++;
      end
      if (run < 3 || owner[0] == owner[1] || owner[1] == owner[2] || owner[0] == owner[2]) continue;
      releases_seen++;
      if (histogram[owner[1]].exists(length[1])) histogram[owner[1]][length[1]]++;
      else histogram[owner[1]][length[1]] = 1;
      if (owner[1] != (owner[0] + 1) % 3 || length[1] > limit[owner[1]]) long_runs++;
    end
    for (int c = 0; c < 3; c++) begin
      string runs = "";
      int unsigned counts[int unsigned];
      counts = histogram[c];
      foreach (counts[n]) runs = {runs, $sformatf(" %0dx%0d", counts[n], n)};
      afl_log::info(
          name, $sformatf(
          "%s: client %0d, weight %0d, runs after stalls:%s", job.name, c, limit[c] - 1, runs));
    end
    if (long_runs != 0)
      afl_log::info(name, $sformatf(
                    "%s: %0d stalls were followed by a skipped client or a run over weight + 1",
                    job.name,
                    long_runs
                    ));
  endfunction

  // AW held off for 2,000 cycles now and then
  task pulse_stalls();
    forever begin
      env.wait_cycles($urandom_range(1500, 600));
      env.mem.awready_stall_pct = 100;
      env.wait_cycles(2000);
      env.mem.awready_stall_pct = 10;
      releases.push_back(env.cycle());
    end
  endtask

  // An apron read may only start once every earlier write to its first word has its B
  task watch_order();
    virtual afl_axi_wr_vif wr = env.mem.wvif;
    virtual afl_axi_rd_vif rd = env.mem.rvif;
    longint unsigned aw_since = 0;
    longint unsigned ar_since = 0;
    bit aw_waiting = 1'b0;
    bit ar_waiting = 1'b0;
    int pending[int unsigned][$];
    forever begin
      @(posedge wr.clk);
      if (wr.rst_n !== 1'b1) continue;
      if (wr.awvalid === 1'b1 && !aw_waiting) begin
        aw_waiting = 1'b1;
        aw_since   = env.cycle();
      end
      if (wr.awvalid === 1'b1 && wr.awready === 1'b1) begin
        aw_waiting = 1'b0;
        aw_start.push_back(aw_since);
        aw_accepted.push_back(env.cycle());
        aw_first.push_back(afl_addr_t'(wr.awaddr) & ~afl_addr_t'(AFL_DW_BYTES - 1));
        aw_last.push_back(afl_addr_t'(aw_first[$] + (int'(wr.awlen) + 1) * AFL_DW_BYTES - 1));
        b_cycle.push_back(0);
        pending[int'(wr.awid)].push_back(aw_start.size() - 1);
      end
      if (wr.bvalid === 1'b1 && wr.bready === 1'b1 && pending.exists(
              int'(wr.bid)
          ) && pending[int'(wr.bid)].size() != 0)
        b_cycle[pending[int'(wr.bid)].pop_front()] = env.cycle();
      if (rd.arvalid === 1'b1 && !ar_waiting) begin
        ar_waiting = 1'b1;
        ar_since   = env.cycle();
      end
      if (rd.arvalid === 1'b1 && rd.arready === 1'b1) begin
        ar_waiting = 1'b0;
        if (rd.arid[AFL_RID_W-1] && rd.arid[AFL_RID_W-2:4] == 'b0100) begin
          afl_addr_t word = afl_addr_t'(rd.araddr) & ~afl_addr_t'(31);
          apron_reads++;
          foreach (aw_start[i])
          if (aw_start[i] < ar_since && aw_first[i] <= word + 31 && aw_last[i] >= word &&
              (b_cycle[i] == 0 || b_cycle[i] >= ar_since)) begin
            order_errors++;
            if (order_errors <= 10)
              afl_log::error(name, $sformatf(
                             "apron read of 0x%010h started in cycle %0d before the B of the write to 0x%010h issued in cycle %0d",
                             word,
                             ar_since,
                             aw_first[i],
                             aw_start[i]
                             ));
          end
        end
      end
    end
  endtask

  virtual task run();
    bit [2:0] sets[6][3] = '{
        '{4, 2, 1},
        '{1, 1, 1},
        '{7, 0, 0},
        '{0, 7, 7},
        '{1, 7, 0},
        '{0, 0, 0}
    };
    bit [9:0] formats[$];
    if (num_slots == 4) begin
      run_small();
      return;
    end
    afl_tnr_cfg::allow_stochastic = $test$plusargs("tnr_stochastic");
    fork
      watch_order();
      pulse_stalls();
    join_none
    foreach (sets[i]) begin
      weights = sets[i];
      if (i == 5) foreach (weights[c]) weights[c] = 3'($urandom());
      run_chain($sformatf("weights %0d", i), i % 2 ? 130 : 96, i % 2 ? 70 : 64, 2, 1'b0);
    end
    report_grants(jobs.size() - 1, aw_start.size());
    afl_log::check(apron_reads > 0, name, "no apron read was seen");
    afl_log::check(releases_seen > 0, name, "no AW stall was followed by runs of all three clients");
    afl_log::info(name, $sformatf("%0d AW stalls followed by runs of all three clients", releases_seen));
    afl_log::info(name, $sformatf(
                  "%0d apron reads checked against %0d write bursts", apron_reads, aw_start.size()
                  ));
  endtask

  // The small build has no TNR: output-only jobs of every plane count under each weight set
  task run_small();
    bit [9:0] formats[4] = '{FMT_A8R8G8B8, 10'd67, 10'd72, FMT_RGBA16F};
    for (int unsigned i = 0; i < 8; i++) begin
      afl_job job = new_job($sformatf("weights %0d", i));
      job.make_copy(72 + 8 * i, 40, FMT_A8R8G8B8);
      job.out_format   = formats[i%4];
      job.weight_out   = 3'($urandom());
      job.weight_tnr   = 3'($urandom());
      job.weight_alpha = 3'($urandom());
      if (i == 0) job.weight_out = 3'd0;
      env.mem.snapshot(sb.image.expected);
      afl_log::info(name, $sformatf(
                    "%s: weights out %0d, TNR %0d, alpha %0d",
                    job.name,
                    job.weight_out,
                    job.weight_tnr,
                    job.weight_alpha
                    ));
      run_job(job);
    end
  endtask
endclass

// ----------------------------------------------------------------------
// Checks of YUV outputs: corners in memory coordinates, padded sizes, pitches,
// siting and alpha fill, each next to a job that must run

class afl_out_config_test extends afl_out_test;
  function new();
    super.new("out_config");
  endfunction

  function afl_job plain_job(string job_name, bit [9:0] format, int unsigned width,
                             int unsigned height, bit flip_x = 1'b0, bit transpose = 1'b0);
    afl_job job = new_job(job_name);
    set_output(job, format, width, height, flip_x, 1'b0, transpose);
    job.out_siting_x = 2'd1;
    job.out_siting_y = 2'd1;
    job.round_mode = 2'd2;
    job.alpha_fill_mode = FILL_OPAQUE;
    random_layer(job, 0, 1'b0, 1'b0, 1'b0);
    job.alpha_fill_slot = 4'd0;
    return job;
  endfunction

  task refuse(afl_job job, bit [7:0] code);
    take_memory();
    print_output(job);
    run_config_error(job, code, 1'b0, 3'd0, 1'b1);
  endtask

  virtual task run();
    afl_job job;

    // a code outside the table
    job = plain_job("format 62", 10'd62, 16, 8);
    job.place(heap);
    refuse(job, ERR_FORMAT);

    // 4:2:2 with OutFlipX on an odd width: even composition edges land on odd memory columns
    job = plain_job("nv16 flipped, even edges", 10'd63, 101, 6, 1'b1);
    job.set_target(0, 0, 100, 6);
    job.place(heap);
    refuse(job, ERR_ODD_CORNER);
    job = plain_job("nv16 flipped, odd edges", 10'd63, 101, 6, 1'b1);
    job.set_target(1, 0, 101, 6);
    run_output_job(job);

    // transposed 4:2:2: composition rows become memory columns
    job = plain_job("nv16 transposed, odd memory column", 10'd63, 12, 20, 1'b0, 1'b1);
    job.set_target(0, 1, 20, 12);
    job.place(heap);
    refuse(job, ERR_ODD_CORNER);
    job = plain_job("nv16 transposed, odd composition column", 10'd63, 12, 20, 1'b0, 1'b1);
    job.set_target(3, 2, 19, 10);
    run_output_job(job);

    // sub-frame with an odd edge
    job = plain_job("p010 odd sub-frame", 10'd81, 16, 8);
    job.subframe_en = 1'b1;
    {job.subframe_left, job.subframe_right, job.subframe_top, job.subframe_bottom} = {
      16'd2, 16'd7, 16'd0, 16'd8
    };
    job.place(heap);
    refuse(job, ERR_ODD_CORNER);

    // padded sizes below the image
    job = plain_job("nv12 luma pad", 10'd67, 16, 8);
    job.out_luma_wpad = 15;
    job.place(heap);
    refuse(job, ERR_IMAGE_SIZE);
    job = plain_job("yuv420p chroma pad", 10'd72, 16, 8);
    job.out_chroma_hpad = 3;
    job.place(heap);
    refuse(job, ERR_IMAGE_SIZE);

    // pitches and plane addresses
    job = plain_job("p010 chroma pitch", 10'd81, 80, 8);
    job.place(heap);
    job.out_chroma_pitch[0] = 32'(afl_out_layout::tight_pitch(job, 1) - 32);
    refuse(job, ERR_ALIGNMENT);
    job = plain_job("yuv444p V plane address", 10'd69, 24, 8);
    job.place(heap);
    job.out_chroma_addr[1] = afl_addr_t'(job.out_chroma_addr[1] + 16);
    refuse(job, ERR_ALIGNMENT);

    // siting 3 counts only on a subsampled axis
    job = plain_job("nv16 siting 3 on x", 10'd63, 16, 8);
    job.out_siting_x = 2'd3;
    job.place(heap);
    refuse(job, ERR_RESERVED_ENUM);
    job = plain_job("nv16 siting 3 on y", 10'd63, 16, 8);
    job.out_siting_y = 2'd3;
    run_output_job(job);

    // no alpha to keep
    job = plain_job("nv12 DESTINATION fill", 10'd67, 16, 8);
    job.alpha_fill_mode = FILL_DESTINATION;
    job.place(heap);
    refuse(job, ERR_ALPHA_FILL);
    run_small_job("good job after the checks");
  endtask
endclass
