// Blit tests: layers, sub-frames, queued jobs and throughput

class afl_blit_1layer_test extends afl_vpp_test;
  function new();
    super.new("blit_1layer");
  endfunction

  virtual task run();
    afl_job job = new_job("blit_1layer");
    job.make_copy(80, 40);
    run_job(job);
  endtask
endclass

// One short ARGB8 row, short enough for the synthesized netlist
class afl_blit_row_test extends afl_vpp_test;
  function new();
    super.new("blit_row");
  endfunction

  virtual task run();
    afl_job job = new_job("blit_row");
    job.make_copy(32, 1);
    run_job(job);
  endtask
endclass

class afl_blit_layers_test extends afl_vpp_test;
  int unsigned random_jobs = 8;

  function new();
    super.new("blit_layers");
    watchdog_cycles = 4000000;
  endfunction

  // Two small layers in one corner of a large target: most tiles get only background
  task run_background_tiles();
    afl_job job = new_job("background tiles");
    job.out_width  = 150;
    job.out_height = 70;
    job.out_format = FMT_B8G8R8A8;
    job.set_target(3, 1, 147, 69);
    job.background_r = 16'h3800;
    job.background_g = 16'h2E66;
    job.background_b = 16'h0000;
    job.background_a = 16'h4000;
    job.alpha_fill_mode = FILL_BACKGROUND;
    job.make_layer(0, FMT_A8R8G8B8, 40, 20, 0, 0, 10, 5, 40, 20);
    job.make_layer(2, FMT_R8G8B8A8, 40, 20, 2, 1, 30, 12, 30, 15);
    job.source_over(2);
    job.slots[2].k1 = 16'hC000;
    job.tag = 32'h0BAC_0001;
    run_job(job);
  endtask

  // The four ARGB8 orders in and out, with clear rectangles cutting every slot
  task run_orders();
    for (int unsigned order = 0; order < 4; order++) begin
      afl_job job = new_job($sformatf("orders %0d", order));
      bit [9:0] format = 10'(FMT_A8B8G8R8 + order);
      job.out_width  = 70;
      job.out_height = 36;
      job.out_format = format;
      job.set_target(0, 0, 70, 36);
      job.alpha_fill_mode = order == 0 ? FILL_DESTINATION : FILL_COMPOSITED;
      job.round_mode = 2'(order % 3);
      for (int unsigned s = 0; s < 4 && s < num_slots; s++) begin
        job.make_layer(s, 10'(FMT_A8B8G8R8 + (order + s) % 4), 64, 32, s, s, 8 * s, 2 * s,
                       60 - 8 * s, 30 - 2 * s);
        job.source_over(s);
        job.slots[s].clear_mask = 8'(1 << s);
      end
      job.set_clear(0, 20, 10, 40, 20);
      job.set_clear(1, 0, 0, 70, 4);
      job.set_clear(2, 50, 0, 70, 36);
      job.set_clear(3, 30, 15, 31, 16);
      job.tag = 32'h0BAC_0010 + order;
      run_job(job);
    end
  endtask

  virtual task run();
    run_background_tiles();
    run_orders();
    for (int unsigned i = 0; i < random_jobs; i++) run_job(random_job($sformatf("random %0d", i)));
  endtask
endclass

class afl_blit_subframe_test extends afl_vpp_test;
  function new();
    super.new("blit_subframe");
  endfunction

  virtual task run();
    afl_job job = new_job("sub-frame inside");
    job.make_copy(130, 50);
    job.make_layer(1, FMT_A2R10G10B10, 100, 40, 0, 0, 20, 6, 100, 40);
    job.source_over(1);
    job.set_target(2, 1, 128, 49);
    job.subframe_en = 1'b1;
    job.subframe_left = 60;
    job.subframe_right = 100;
    job.subframe_top = 20;
    job.subframe_bottom = 45;
    run_job(job);

    // a sub-frame that starts mid-tile and ends on the target edge
    job = new_job("sub-frame at the edge");
    job.make_copy(100, 40, FMT_A8B8G8R8);
    job.subframe_en = 1'b1;
    job.subframe_left = 33;
    job.subframe_right = 100;
    job.subframe_top = 31;
    job.subframe_bottom = 40;
    run_job(job);

    for (int unsigned i = 0; i < 3; i++) begin
      job = new_job($sformatf("random sub-frame %0d", i));
      if (!job.randomize() with {subframe_knob == 1'b1;}) afl_log::error(name, "randomize failed");
      run_job(job);
    end
  endtask
endclass

// Slots 4 to 7 exist only in the large build; the small one must refuse them
class afl_blit_small_slots_test extends afl_vpp_test;
  function new();
    super.new("blit_small_slots");
  endfunction

  virtual task run();
    afl_job job = new_job("upper slots");
    job.make_copy(40, 20);
    job.make_layer(5, FMT_A8R8G8B8, 30, 10, 0, 0, 4, 4, 30, 10);
    job.source_over(5);
    job.make_layer(7, FMT_A8B8G8R8, 20, 20, 0, 0, 10, 0, 20, 20);
    job.source_over(7);
    if (num_slots == 8) begin
      run_job(job);
    end else begin
      run_config_error(job, ERR_FEATURE, 1'b1, 3'd5);
      run_small_job("after the refused slots");
    end
  endtask
endclass

class afl_back_to_back_test extends afl_vpp_test;
  function new();
    super.new("back_to_back");
    watchdog_cycles = 4000000;
  endfunction

  virtual task run();
    afl_job jobs[$];
    afl_job first;
    afl_job second;

    // four different jobs queued at once
    for (int unsigned i = 0; i < 4; i++) begin
      afl_job job = random_job($sformatf("queued %0d", i));
      prepare(job);
      jobs.push_back(job);
    end
    foreach (jobs[i]) ring(jobs[i]);
    foreach (jobs[i]) begin
      check_report(jobs[i], END_DONE);
      sb.expect_job(jobs[i]);
    end
    env.mem.wait_idle(10000);
    check_irq(IRQ_DONE);
    sb.check("queued jobs");

    // the same job twice with only slot 0's rectangles moved; the second wins
    first = new_job("rectangle before");
    first.make_copy(90, 40);
    first.make_layer(1, FMT_A8R8G8B8, 90, 40, 0, 0, 0, 0, 90, 40);
    first.source_over(1);
    first.slots[0].set_rects(0, 0, 0, 0, 50, 30);
    prepare(first);
    second = new_job("rectangle after");
    second.make_copy(90, 40);
    second.make_layer(1, FMT_A8R8G8B8, 90, 40, 0, 0, 0, 0, 90, 40);
    second.source_over(1);
    second.tag = first.tag + 1;
    second.out_addr = first.out_addr;
    second.out_pitch = first.out_pitch;
    second.desc_addr = heap.alloc(DESC_SIZE, 256);
    foreach (second.slots[s]) begin
      second.slots[s].plane_addr  = first.slots[s].plane_addr;
      second.slots[s].plane_pitch = first.slots[s].plane_pitch;
    end
    second.slots[0].set_rects(10, 5, 30, 8, 50, 30);
    load_descriptor(second);
    second.add_descriptor_guard(env.mem);
    ring(first);
    ring(second);
    check_report(first, END_DONE);
    check_report(second, END_DONE);
    sb.expect_job(first);
    sb.expect_job(second);
    env.mem.wait_idle(10000);
    check_irq(IRQ_DONE);
    sb.check("rectangle change");
  endtask

  function void load_descriptor(afl_job job);
    bit [7:0] descriptor[];
    job.pack(descriptor);
    foreach (descriptor[i]) sb.image.poke(afl_addr_t'(job.desc_addr + i), descriptor[i]);
  endfunction
endclass

// Four full-frame ARGB8 layers at 1:1 under 200 cycles of read latency
class afl_perf_4layer_test extends afl_vpp_test;
  localparam int unsigned WIDTH = 512;
  localparam int unsigned LAYERS = 4;
  localparam real TARGET = 3.5;
  int unsigned height = 256;

  function new();
    super.new("perf_4layer");
    void'($value$plusargs("height=%d", height));
    watchdog_cycles = 3000000;
  endfunction

  virtual task run();
    afl_job job = new_job("perf_4layer");
    bit seen;
    longint unsigned cycles;
    real rate;
    bit [2:0] line_shape = 3'd3;
    void'($value$plusargs("line_shape=%d", line_shape));
    env.mem.rd_latency = 200;
    env.mem.rvalid_hold_pct = 25;
    job.make_copy(WIDTH, height);
    for (int unsigned s = 1; s < LAYERS; s++) begin
      job.make_layer(s, FMT_A8R8G8B8, WIDTH, height, 0, 0, 0, 0, WIDTH, height);
      job.source_over(s);
      job.slots[s].k1 = 16'hA000;
    end

    // whole 256-byte rows suit a 1:1 raster walk; the shape can be overridden with +line_shape=N
    for (int unsigned s = 0; s < LAYERS; s++) job.slots[s].line_shape = line_shape;
    prepare(job);

    // only DONE may raise irq, so its rising edge ends the interval
    env.apb.write_check(REG_IRQ_MASK, 32'h1E);
    ring(job);
    env.perf.start("perf_4layer");
    env.wait_irq(report_timeout, seen);
    env.perf.stop("perf_4layer");
    if (!seen) afl_log::error(name, "no completion interrupt");
    cycles = env.perf.cycles("perf_4layer");
    rate = cycles == 0 ? 0.0 : real'(LAYERS * WIDTH * height) / real'(cycles);
    env.perf.report("pixel_layers_per_clock", rate);
    env.perf.report_cycles("perf_4layer");
    if (rate < TARGET)
      afl_log::error(name, $sformatf("%0.3f pixel-layers per clock, below the target of %0.1f",
                                     rate, TARGET));
    env.apb.write_check(REG_IRQ_MASK, 32'h0);
    finish_job(job);
  endtask
endclass

// A few ordinary jobs; the random start state comes from the simulator's options
class afl_random_init_test extends afl_vpp_test;
  function new();
    super.new("random_init");
  endfunction

  virtual task run();
    afl_job job = new_job("first after random start");
    job.make_copy(64, 32);
    run_job(job);
    run_job(random_job("random after random start"));
  endtask
endclass

// One deliberately wrong expected byte must make the scoreboard fail
class afl_scoreboard_selfcheck_test extends afl_vpp_test;
  function new();
    super.new("scoreboard_selfcheck");
  endfunction

  virtual task run();
    afl_job job = new_job("selfcheck");
    afl_byte_map_t written;
    afl_addr_t victim;
    int unsigned failures;
    job.make_copy(48, 20);
    job.source_over(0);
    job.slots[0].k1 = 16'h9000;
    prepare(job);
    ring(job);
    check_report(job, END_DONE);
    env.mem.wait_idle(10000);
    sb.expect_job(job);
    check_irq(IRQ_DONE);
    failures = sb.compare("selfcheck honest");
    afl_log::check(failures == 0, name, $sformatf("%0d differences before the corruption", failures
                   ));

    sb.predict(job, written);
    void'(written.first(victim));
    sb.image.expected[victim] = ~sb.image.expected[victim];
    failures = sb.compare("selfcheck corrupted");
    afl_log::check(failures == 1, name, $sformatf(
                   "scoreboard found %0d differences, expected exactly 1", failures));
    sb.image.expected[victim] = ~sb.image.expected[victim];
    sb.check("selfcheck restored");
  endtask
endclass

// Inf and NaN in an FP16 source under each special-value mode, with the warnings they raise
class afl_fp16_specials_test extends afl_vpp_test;
  function new();
    super.new("fp16_specials");
  endfunction

  function void sprinkle(afl_job job, int unsigned slot_index);
    afl_slot_cfg slot = job.slots[slot_index];
    bit [15:0] specials[6] = '{16'h7C00, 16'hFC00, 16'h7E00, 16'hFE01, 16'h7BFF, 16'h0001};
    for (int unsigned i = 0; i < 60; i++) begin
      int unsigned x = $urandom_range(slot.img_width - 1, 0);
      int unsigned y = $urandom_range(slot.img_height - 1, 0);
      int unsigned component = $urandom_range(3, 0);
      bit [15:0] value = specials[$urandom_range(5, 0)];
      afl_addr_t address = afl_addr_t'(slot.plane_addr[0] + y * slot.plane_pitch[0] + x * 8 + 2 * component);
      sb.image.poke(address, value[7:0]);
      sb.image.poke(afl_addr_t'(address + 1), value[15:8]);
    end
  endfunction

  virtual task run();
    bit [31:0] warn;
    bit [31:0] raw;
    bit slverr;
    bit [2:0] want_unpack;
    bit [2:0] want_blender;
    for (int unsigned mode = 0; mode < 3; mode++) begin
      afl_job job = new_job($sformatf("specials mode %0d", mode));
      job.make_copy(48, 16, FMT_RGBA16F);
      job.out_fp16_mode   = 2'd0;
      job.alpha_fill_mode = FILL_COMPOSITED;
      job.make_layer(1, FMT_RGBA16F, 40, 16, 0, 0, 4, 0, 40, 16);
      job.slots[1].fp16_mode = 2'(mode);
      job.slots[1].src_fact_c = SRC_C_K1;
      job.slots[1].dst_fact_c = DST_C_K2;
      job.slots[1].src_fact_a = SRC_A_K1;
      job.slots[1].dst_fact_a = DST_A_K2;
      job.slots[1].k1 = 16'hC000;
      job.slots[1].k2 = 16'h4000;
      prepare(job);
      sprinkle(job, 1);
      ring(job);
      check_report(job, END_DONE);
      env.mem.wait_idle(10000);
      sb.expect_job(job);
      want_unpack  = sb.model.warn_unpack;
      want_blender = sb.model.warn_blender;
      env.apb.read(REG_WARN, warn, slverr);
      afl_log::check(
          warn[REG_WARN_UNPACK_LSB+:3] == want_unpack && warn[REG_WARN_BLENDER_LSB+:3] == want_blender,
          name, $sformatf(
          "%s: WARN 0x%05h, expected UNPACK %03b and BLENDER %03b",
          job.name,
          warn,
          want_unpack,
          want_blender
          ));
      env.apb.read(REG_IRQ_RAW, raw, slverr);
      afl_log::check(raw[REG_IRQ_RAW_WARN_LSB] == (want_unpack != 0 || want_blender != 0), name,
                     $sformatf("%s: IRQ_RAW 0x%02h", job.name, raw[4:0]));
      env.apb.write_check(REG_WARN, 32'hFFFF_FFFF);
      check_irq(IRQ_DONE);
      sb.check(job.name);
    end
  endtask
endclass
