// Way split of the surface cache for known and random stream mixes
module tb_afl_cache_ways;
  import afl_pkg::*;
  import afl_cache_pkg::*;

  localparam int unsigned TimeoutCycles = 200_000;
  localparam int unsigned RandomJobs = 400;
  localparam int unsigned ReadyCycles = 4 * CACHE_WAYS + 16;

  logic clk;
  logic rst_n;
  logic [SHAPES-1:0][CACHE_WAYS-1:0] shape_ways;
  logic ready;
  int errors;
  int jobs;

  afl_cfg_if cfg (.clk(clk));

  afl_cache_ways u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg.unit),
      .shape_ways(shape_ways),
      .ready     (ready)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (TimeoutCycles) @(posedge clk);
    $fatal(1, "tb_afl_cache_ways: watchdog expired");
  end

  // Planes read by one slot
  function automatic int streams_of(input afl_format_e format);
    case (format)
      FMT_A8R8G8B8, FMT_A2R10G10B10, FMT_FP16_RGBA: return 1;
      FMT_Y8_UV8_420, FMT_Y10_UV10_422, FMT_Y16_VU16_444: return 2;
      default: return 3;
    endcase
  endfunction

  function automatic afl_format_e random_format();
    case ($urandom_range(
        0, 5
    ))
      0: return FMT_A8R8G8B8;
      1: return FMT_FP16_RGBA;
      2: return FMT_Y8_UV8_420;
      3: return FMT_Y16_VU16_444;
      4: return FMT_Y8_U8_V8_420;
      default: return FMT_Y12_U12_V12_422;
    endcase
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors < 20) $error("tb_afl_cache_ways: job %0d: %s", jobs, what);
  endtask

  task automatic clear_slots();
    cfg.cfg = afl_desc_t'(0);
    for (int s = 0; s < NUM_SLOTS; s++) begin
      cfg.cfg.slot[s].fmt.pixel_format = random_format();
      cfg.cfg.slot[s].fmt.line_shape   = afl_line_shape_e'($urandom_range(0, 3));
    end
  endtask

  task automatic set_slot(input int slot, input afl_format_e format, input int shape);
    cfg.cfg.slot[slot].ctrl.enable = 1'b1;
    cfg.cfg.slot[slot].fmt.pixel_format = format;
    cfg.cfg.slot[slot].fmt.line_shape = afl_line_shape_e'(shape);
  endtask

  // Start a job and check the split once the cache is ready
  task automatic run_job();
    int streams[SHAPES];
    int ways[SHAPES];
    int first[SHAPES];
    int used_shapes;
    int waited;
    bit any_stream;
    logic [CACHE_WAYS-1:0] taken;

    foreach (streams[k]) streams[k] = 0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (cfg.cfg.slot[s].ctrl.enable) begin
        streams[int'(cfg.cfg.slot[s].fmt.line_shape)] +=
            streams_of(cfg.cfg.slot[s].fmt.pixel_format);
      end
    end
    any_stream  = 1'b0;
    used_shapes = 0;
    foreach (streams[k]) begin
      if (streams[k] != 0) begin
        any_stream = 1'b1;
        used_shapes++;
      end
    end

    @(negedge clk);
    cfg.job_start  = 1'b1;
    cfg.job_active = 1'b1;
    @(negedge clk);
    cfg.job_start = 1'b0;
    waited = 0;
    while (!ready && waited < ReadyCycles) begin
      @(negedge clk);
      waited++;
    end
    if (!ready) begin
      fail("cache not ready");
      return;
    end
    if (!any_stream) begin
      jobs++;
      return;
    end

    // Counts and contiguous, disjoint ranges
    taken = '0;
    for (int k = 0; k < SHAPES; k++) begin
      bit ended;
      ways[k] = 0;
      first[k] = -1;
      ended = 1'b0;
      for (int w = 0; w < CACHE_WAYS; w++) begin
        if (shape_ways[k][w]) begin
          if (ended) fail($sformatf("shape %0d ways not contiguous: %b", k, shape_ways[k]));
          if (taken[w]) fail($sformatf("way %0d given to two shapes", w));
          if (first[k] < 0) first[k] = w;
          taken[w] = 1'b1;
          ways[k]++;
        end else if (first[k] >= 0) begin
          ended = 1'b1;
        end
      end
      if (streams[k] == 0 && ways[k] != 0)
        fail($sformatf("unused shape %0d has %0d ways", k, ways[k]));
      if (streams[k] != 0 && ways[k] == 0)
        fail($sformatf("shape %0d with %0d streams has no way", k, streams[k]));
    end
    if (taken != '1) fail($sformatf("ways %b left unassigned", ~taken));

    // Highest averages: no shape could claim a way from a shape that got more than one
    for (int i = 0; i < SHAPES; i++) begin
      for (int j = 0; j < SHAPES; j++) begin
        if (i != j && ways[i] >= 2 && streams[j] != 0 &&
            streams[i] * (ways[j] + 1) < streams[j] * ways[i]) begin
          fail($sformatf(
               "shape %0d has %0d ways for %0d streams, shape %0d %0d ways for %0d streams",
               i,
               ways[i],
               streams[i],
               j,
               ways[j],
               streams[j]
               ));
        end
      end
    end
    jobs++;
  endtask

  initial begin
    errors = 0;
    jobs = 0;
    cfg.cfg = afl_desc_t'(0);
    cfg.job_start = 1'b0;
    cfg.job_active = 1'b0;
    cfg.stop = 1'b0;
    cfg.surface_id = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // Known mixes
    clear_slots();
    set_slot(0, FMT_A8R8G8B8, 0);
    run_job();

    clear_slots();
    set_slot(0, FMT_Y8_U8_V8_420, 0);
    set_slot(1, FMT_A8R8G8B8, 1);
    run_job();

    clear_slots();
    set_slot(0, FMT_A8R8G8B8, 3);
    set_slot(1, FMT_A8R8G8B8, 2);
    set_slot(2, FMT_Y8_UV8_420, 1);
    set_slot(3, FMT_Y8_U8_V8_420, 0);
    run_job();

    clear_slots();
    set_slot(NUM_SLOTS - 1, FMT_Y8_UV8_420, 3);
    set_slot(0, FMT_A8R8G8B8, 2);
    run_job();

    clear_slots();
    run_job();

    // Random mixes
    for (int n = 0; n < RandomJobs; n++) begin
      clear_slots();
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if ($urandom_range(0, 1) == 0) begin
          set_slot(s, random_format(), $urandom_range(0, 3));
        end
      end
      run_job();
      if ($urandom_range(0, 3) == 0) begin
        @(negedge clk);
        cfg.job_active = 1'b0;
        repeat ($urandom_range(0, 5)) @(negedge clk);
      end
    end

    if (errors != 0) $fatal(1, "tb_afl_cache_ways: %0d errors", errors);
    $display("tb_afl_cache_ways: %0d jobs, %0d ways", jobs, CACHE_WAYS);
    $display("PASS");
    $finish;
  end

endmodule
