// Reference model and scoreboard against values worked out by hand; needs no block
class afl_model_selftest extends afl_vpp_test;

  function new();
    super.new("model_selftest");
    watchdog_cycles = 200000;
  endfunction

  // The block is not touched, so there is nothing to read back after reset
  virtual task initial_reset();
    env.rst.apply(reset_cycles);
    sb   = new(env.mem);
    heap = new();
  endtask

  function void expect16(string what, bit [15:0] got, bit [15:0] want);
    afl_log::check(got == want, name, $sformatf("%s: 0x%04h, expected 0x%04h", what, got, want));
  endfunction

  function void expect_int(string what, longint got, longint want);
    afl_log::check(got == want, name, $sformatf("%s: %0d, expected %0d", what, got, want));
  endfunction

  function void check_arithmetic();
    // code / 65535
    expect16("unorm 0", afl_fp16::from_unorm16(16'h0000), 16'h0000);
    expect16("unorm 65535", afl_fp16::from_unorm16(16'hFFFF), 16'h3C00);
    expect16("unorm 0x8080", afl_fp16::from_unorm16(16'h8080), 16'h3804);
    expect16("unorm 0x0101", afl_fp16::from_unorm16(16'h0101), 16'h1C04);
    expect16("unorm 1", afl_fp16::from_unorm16(16'h0001), 16'h0100);

    // U0.16 constants
    expect16("k 0xFFFF", afl_fp16::from_u016(16'hFFFF), 16'h3C00);
    expect16("k 0x8000", afl_fp16::from_u016(16'h8000), 16'h3800);
    expect_int("widen 0x8000", afl_fp16::widen(16'h8000), 32769);

    // A16
    expect_int("A16 0.5", afl_fp16::alpha16(16'h3800), 32768);
    expect_int("A16 1.0", afl_fp16::alpha16(16'h3C00), 65536);
    expect_int("A16 2.0", afl_fp16::alpha16(16'h4000), 65536);
    expect_int("A16 -1", afl_fp16::alpha16(16'hBC00), 0);
    expect_int("A16 NaN", afl_fp16::alpha16(16'h7E00), 0);
    expect_int("A16 2^-8", afl_fp16::alpha16(16'h1C00), 256);
    expect_int("A16 2^-24", afl_fp16::alpha16(16'h0001), 0);
    expect_int("A16 0x3804", afl_fp16::alpha16(16'h3804), 32896);

    // blend sums
    expect16("1*1 + 0", afl_fp16::blend(65536, 16'h3C00, 0, 16'h4000), 16'h3C00);
    expect16("0.5*1 + 0.5*0.5", afl_fp16::blend(32768, 16'h3C00, 32768, 16'h3800), 16'h3A00);
    expect16("max + max", afl_fp16::blend(65536, 16'h7BFF, 65536, 16'h7BFF), 16'h7C00);
    expect16("Inf*0", afl_fp16::blend(0, 16'h7C00, 65536, 16'h3C00), 16'h7E00);
    expect16("Inf - Inf", afl_fp16::blend(65536, 16'h7C00, 65536, 16'hFC00), 16'h7E00);
    expect16("-Inf + 1", afl_fp16::blend(65536, 16'hFC00, 65536, 16'h3C00), 16'hFC00);
    expect16("NaN * 0", afl_fp16::blend(0, 16'h7D00, 0, 16'h3C00), 16'h7E00);
    expect16("1 - 1", afl_fp16::blend(65536, 16'hBC00, 65536, 16'h3C00), 16'h0000);
    expect16("half of 2^-24", afl_fp16::blend(32768, 16'h0001, 0, 16'h0000), 16'h0000);
    expect16("half of 3*2^-24", afl_fp16::blend(32768, 16'h0003, 0, 16'h0000), 16'h0002);
    expect16("0.5019*0.5019", afl_fp16::blend(32896, 16'h3804, 0, 16'h0000), 16'h3408);
    expect16("65504 + 16", afl_fp16::blend(65536, 16'h7BFF, 65536, 16'h4C00), 16'h7C00);
    expect16("65504 + 8", afl_fp16::blend(65536, 16'h7BFF, 65536, 16'h4800), 16'h7BFF);

    // output codes
    expect_int("0x3804 trunc", afl_fp16::to_code(16'h3804, 8, 0), 127);
    expect_int("0x3804 half up", afl_fp16::to_code(16'h3804, 8, 1), 128);
    expect_int("0x3804 even", afl_fp16::to_code(16'h3804, 8, 2), 128);
    expect_int("0x3408 8 bit", afl_fp16::to_code(16'h3408, 8, 2), 64);
    expect_int("1.0 10 bit", afl_fp16::to_code(16'h3C00, 10, 0), 1023);
    expect_int("NaN", afl_fp16::to_code(16'h7E00, 8, 2), 0);
    expect_int("-0.5", afl_fp16::to_code(16'hB800, 8, 2), 0);
    expect_int("0.5 2 bit even", afl_fp16::to_code(16'h3800, 2, 2), 2);
    expect_int("0.5 2 bit trunc", afl_fp16::to_code(16'h3800, 2, 0), 1);
    expect_int("0.5 8 bit even", afl_fp16::to_code(16'h3800, 8, 2), 128);
    expect_int("0.5 8 bit trunc", afl_fp16::to_code(16'h3800, 8, 0), 127);

    // widening
    expect_int("10 bit 0x3FF", afl_ref_model::widen(10'h3FF, 10, 1'b1), 16'hFFFF);
    expect_int("10 bit 0x200", afl_ref_model::widen(10'h200, 10, 1'b1), 16'h8020);
    expect_int("2 bit 2", afl_ref_model::widen(2, 2, 1'b1), 16'hAAAA);
    expect_int("8 bit zero pad", afl_ref_model::widen(8'h80, 8, 1'b0), 16'h8000);

    // special values
    expect16("CLIP +Inf", afl_fp16::special(16'h7C00, 2), 16'h7BFF);
    expect16("CLIP -Inf", afl_fp16::special(16'hFC00, 2), 16'hFBFF);
    expect16("SET_ZERO NaN", afl_fp16::special(16'hFE01, 1), 16'h0000);
  endfunction

  // One A8R8G8B8 pixel (B, G, R, A) = (0x00, 0x80, 0xFF, 0x80) laid source-over
  // on black: R = 0.50195 -> 0x80, G = 0.50195^2 = 0.25195 -> 0x40, A = 0x80.
  function void check_tiny_job(afl_job job);
    afl_byte_map_t written;
    afl_addr_t pixel;
    bit [7:0] want[4] = '{8'h00, 8'h40, 8'h80, 8'h80};
    job.make_copy(4, 2);
    job.source_over(0);
    job.alpha_fill_mode = FILL_COMPOSITED;
    job.place(heap);
    job.load(sb.image);
    pixel = job.slots[0].plane_addr[0];
    sb.image.poke(afl_addr_t'(pixel + 0), 8'h00);
    sb.image.poke(afl_addr_t'(pixel + 1), 8'h80);
    sb.image.poke(afl_addr_t'(pixel + 2), 8'hFF);
    sb.image.poke(afl_addr_t'(pixel + 3), 8'h80);
    sb.predict(job, written);
    expect_int("bytes written by a 4x2 ARGB8 job", written.size(), 32);
    for (int i = 0; i < 4; i++)
    expect_int($sformatf("pixel (0, 0) byte %0d", i), written[afl_addr_t'(job.out_addr+i)],
               want[i]);

    // a copy without blending returns the source bytes, alpha included
    job.slots[0].src_fact_c = SRC_C_K1;
    job.slots[0].dst_fact_c = DST_C_ZERO;
    job.slots[0].src_fact_a = SRC_A_K1;
    job.slots[0].dst_fact_a = DST_A_ZERO;
    sb.predict(job, written);
    for (int y = 0; y < 2; y++)
    for (int i = 0; i < 16; i++)
    expect_int($sformatf("copy row %0d byte %0d", y, i),
               written[afl_addr_t'(job.out_addr+y*job.out_pitch+i)], sb.image.read(
               afl_addr_t'(job.slots[0].plane_addr[0] + y * job.slots[0].plane_pitch[0] + i)));
  endfunction

  // Writes the prediction into memory as a perfect block would
  function void emulate_block(afl_job job);
    afl_byte_map_t written;
    afl_addr_t address;
    sb.predict(job, written);
    if (written.first(address)) begin
      do begin
        env.mem.mem[address] = written[address];
        if (env.mem.write_counts.exists(address)) env.mem.write_counts[address]++;
        else env.mem.write_counts[address] = 1;
      end while (written.next(
          address
      ));
    end
  endfunction

  // A right image passes; one wrong expected byte or one extra write fails
  function void check_scoreboard();
    afl_job job = new_job("emulated");
    afl_byte_map_t written;
    afl_addr_t victim;
    bit [7:0] saved;
    int unsigned failures;
    void'(job.randomize());
    job.place(heap);
    job.load(sb.image);
    emulate_block(job);
    sb.expect_job(job);
    expect_int("differences on a right image", sb.compare("emulated"), 0);

    sb.predict(job, written);
    void'(written.first(victim));
    saved = sb.image.expected[victim];
    sb.image.expected[victim] = ~saved;
    failures = sb.compare("corrupted expectation");
    expect_int("differences with one corrupted expected byte", failures, 1);
    sb.image.expected[victim] = saved;

    env.mem.write_counts[victim]++;
    failures = sb.compare("double write");
    expect_int("differences with one byte written twice", failures, 1);
    env.mem.write_counts[victim]--;

    env.mem.write_counts[afl_addr_t'(job.out_addr-1)] = 1;
    failures = sb.compare("stray write");
    expect_int("differences with one stray write", failures, 1);
    env.mem.write_counts.delete(afl_addr_t'(job.out_addr - 1));
    sb.check("emulated");
  endfunction

  // pack() and unpack() agree on every field, for random jobs
  function void check_round_trip();
    for (int unsigned i = 0; i < 10; i++) begin
      afl_job job = new_job("packed");
      afl_job copy = new_job("unpacked");
      bit [7:0] first[];
      bit [7:0] second[];
      void'(job.randomize());
      job.place(heap);
      job.pack(first);
      copy.unpack(first);
      copy.pack(second);
      afl_log::check(first == second, name, $sformatf("descriptor round trip %0d differs", i));
    end
  endfunction

  // Many random jobs through the model, for speed and for the formats it knows
  function void check_random_jobs(int unsigned count);
    afl_byte_map_t   written;
    longint unsigned pixels = 0;
    for (int unsigned i = 0; i < count; i++) begin
      afl_job job = new_job($sformatf("random %0d", i));
      void'(job.randomize());
      job.place(heap);
      job.load(sb.image);
      sb.predict(job, written);
      pixels += written.size();
    end
    afl_log::info(name, $sformatf("%0d random jobs predicted, %0d output bytes", count, pixels));
  endfunction

  // The throughput test's job, to time the model alone
  function void check_large_job();
    afl_job job = new_job("large");
    afl_byte_map_t written;
    job.make_copy(512, 256);
    for (int unsigned s = 1; s < 4; s++) begin
      job.make_layer(s, FMT_A8R8G8B8, 512, 256, 0, 0, 0, 0, 512, 256);
      job.source_over(s);
    end
    job.place(heap);
    job.load(sb.image);
    afl_log::info(name, "large job loaded");
    sb.predict(job, written);
    expect_int("bytes of the large job", written.size(), 512 * 256 * 4);
  endfunction

  // Random operands and results for an outside cross-check of the arithmetic
  function void dump_arithmetic(string path);
    int file = $fopen(path, "w");
    for (int i = 0; i < 20000; i++) begin
      bit [16:0] fs = $urandom_range(
          3, 0
      ) == 0 ? 17'($urandom_range(
          1, 0
      ) * 65536) : 17'($urandom_range(
          65536, 0
      ));
      bit [16:0] fd = $urandom_range(
          3, 0
      ) == 0 ? 17'($urandom_range(
          1, 0
      ) * 65536) : 17'($urandom_range(
          65536, 0
      ));
      bit [15:0] src = 16'($urandom());
      bit [15:0] dst = 16'($urandom());
      bit [15:0] code = 16'($urandom());
      bit [15:0] k = 16'($urandom());
      bit [1:0] mode = 2'($urandom_range(2, 0));
      int unsigned bits = $urandom_range(1, 0) ? 8 : 10;
      $fdisplay(file, "blend %0d %0d %0d %0d %0d", fs, src, fd, dst, afl_fp16::blend(fs, src, fd,
                                                                                     dst));
      $fdisplay(file, "unorm %0d %0d", code, afl_fp16::from_unorm16(code));
      $fdisplay(file, "u016 %0d %0d", k, afl_fp16::from_u016(k));
      $fdisplay(file, "alpha16 %0d %0d", src, afl_fp16::alpha16(src));
      $fdisplay(file, "code %0d %0d %0d %0d", dst, bits, mode, afl_fp16::to_code(dst, bits, mode));
    end
    $fclose(file);
  endfunction

  virtual task run();
    afl_job job = new_job("tiny");
    string  path;
    if ($value$plusargs("dump_arithmetic=%s", path)) dump_arithmetic(path);
    check_arithmetic();
    check_tiny_job(job);
    check_scoreboard();
    check_round_trip();
    check_random_jobs(20);
    if ($test$plusargs("large_job")) check_large_job();
  endtask

  virtual function void check();
  endfunction

endclass
