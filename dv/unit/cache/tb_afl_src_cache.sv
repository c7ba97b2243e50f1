// Unit test of afl_src_cache against a behavioural footprint model
module tb_afl_src_cache;
  import afl_pkg::*;
  import afl_cache_pkg::*;

  localparam int unsigned TimeoutCycles = 2_000_000;
  localparam int unsigned BeatBytes = AXI_DW / 8;
  localparam int unsigned Halves = WORD_W / AXI_DW;

  typedef struct packed {
    logic [ADDR_W-1:0] base;
    logic [31:0]       pitch;
    logic [16:0]       width;
    logic [16:0]       height;
    logic [1:0]        bpp_log;
  } plane_t;

  typedef struct packed {
    afl_fill_req_t req;
    logic [31:0]   start;
    logic [15:0]   beat;
  } fill_entry_t;

  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;

  afl_cfg_if cfg (.clk(clk));
  afl_stream_if #(.T(afl_fp_req_t)) fp_req (.clk(clk));
  afl_stream_if #(.T(afl_fp_data_t)) fp_data (.clk(clk));
  afl_fill_if fill (.clk(clk));

  afl_src_cache u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg.unit),
      .fp_req_in  (fp_req.sink),
      .fp_data_out(fp_data.source),
      .fill       (fill.cache)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle++;

  initial begin
    repeat (TimeoutCycles) @(posedge clk);
    $fatal(1, "tb_afl_src_cache: watchdog expired");
  end

  // ---------------------------------------------------------------------------
  // Memory and surfaces
  // ---------------------------------------------------------------------------
  byte unsigned mem[logic [ADDR_W-1:0]];
  plane_t planes[DESC_SLOTS][PLANES];
  int plane_total[DESC_SLOTS];
  bit slot_on[DESC_SLOTS];

  function automatic byte unsigned mem_byte(input logic [ADDR_W-1:0] addr);
    if (!mem.exists(addr)) mem[addr] = 8'($urandom());
    return mem[addr];
  endfunction

  function automatic afl_fp_data_t model(input afl_fp_req_t req);
    afl_fp_data_t expect_data;
    plane_t plane = planes[req.slot][req.plane];
    int bpp = 1 << plane.bpp_log;
    expect_data = '0;
    expect_data.nofetch = req.nofetch;
    expect_data.slot = req.slot;
    expect_data.plane = req.plane;
    expect_data.rec = req.rec;
    if (!req.nofetch) begin
      for (int r = 0; r < FP_ROWS; r++) begin
        for (int c = 0; c < FP_COLS; c++) begin
          int x = int'(req.x) + c;
          int y = int'(req.y) + r;
          logic [ADDR_W-1:0] addr;
          if (x < int'(req.clamp.x0)) x = int'(req.clamp.x0);
          if (x > int'(req.clamp.x1) - 1) x = int'(req.clamp.x1) - 1;
          if (y < int'(req.clamp.y0)) y = int'(req.clamp.y0);
          if (y > int'(req.clamp.y1) - 1) y = int'(req.clamp.y1) - 1;
          addr = plane.base + ADDR_W'(y) * ADDR_W'(plane.pitch) + ADDR_W'(x * bpp);
          for (int j = 0; j < bpp; j++) begin
            expect_data.data[8*(8*(8*r+c)+j)+:8] = mem_byte(addr + ADDR_W'(j));
          end
        end
      end
    end
    return expect_data;
  endfunction

  // Slot set-up: base, padded size and pitch of each plane
  task automatic set_slot(input int slot, input afl_format_e format, input afl_line_shape_e shape,
                          input logic [ADDR_W-1:0] base, input int width, input int height,
                          input int pitch_pad);
    int count = int'(plane_count(format));
    slot_on[slot] = 1'b1;
    plane_total[slot] = count;
    cfg.cfg.slot[slot].ctrl.enable = 1'b1;
    cfg.cfg.slot[slot].fmt.pixel_format = format;
    cfg.cfg.slot[slot].fmt.line_shape = shape;
    cfg.cfg.slot[slot].luma_wpad = 16'(width - 1);
    cfg.cfg.slot[slot].luma_hpad = 16'(height - 1);
    cfg.cfg.slot[slot].chroma_wpad = 16'((width + 1) / 2 - 1);
    cfg.cfg.slot[slot].chroma_hpad = 16'((height + 1) / 2 - 1);
    for (int p = 0; p < count; p++) begin
      int w = p == 0 ? width : (width + 1) / 2;
      int h = p == 0 ? height : (height + 1) / 2;
      int bpp_log = int'(bytes_per_pixel_log2(format, PLANE_W'(p)));
      int sample_log = int'(sample_bytes_log2(format, PLANE_W'(p)));
      int row_bytes;
      // Chroma footprint columns hold several samples
      w = ((w << sample_log) + (1 << bpp_log) - 1) >> bpp_log;
      row_bytes = ((w << bpp_log) + 31) / 32 * 32;
      planes[slot][p].base = base + ADDR_W'(p) * ADDR_W'('h40_0000);
      planes[slot][p].pitch = 32'(row_bytes + 32 * pitch_pad);
      planes[slot][p].width = 17'(w);
      planes[slot][p].height = 17'(h);
      planes[slot][p].bpp_log = 2'(bpp_log);
      cfg.cfg.slot[slot].plane_addr[p] = 64'(planes[slot][p].base);
      cfg.cfg.slot[slot].plane_pitch[p] = planes[slot][p].pitch;
      cfg.surface_id[slot][p] = SURF_ID_W'(3 * slot + p);
    end
  endtask

  task automatic clear_job();
    cfg.cfg = afl_desc_t'(0);
    cfg.surface_id = '0;
    mem.delete();
    foreach (slot_on[s]) begin
      slot_on[s] = 1'b0;
      plane_total[s] = 0;
    end
  endtask

  task automatic start_job();
    @(negedge clk);
    cfg.job_start  = 1'b1;
    cfg.job_active = 1'b1;
    @(negedge clk);
    cfg.job_start = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Fill responder
  // ---------------------------------------------------------------------------
  fill_entry_t fills[$];
  int fill_ready_rate;
  int fill_latency_max;
  int fill_count;
  bit half_pending;
  int half_entry;

  function automatic int plane_of(input logic [ADDR_W-1:0] addr, output plane_t found);
    foreach (planes[s, p]) begin
      if (slot_on[s] && p < plane_total[s] && addr >= planes[s][p].base
          && addr < planes[s][p].base + ADDR_W'(planes[s][p].pitch) * ADDR_W'(planes[s][p].height)) begin
        found = planes[s][p];
        return 1;
      end
    end
    return 0;
  endfunction

  // Every fetched word must lie inside a plane's padded size
  task automatic check_fill(input afl_fill_req_t req);
    plane_t plane;
    if (plane_of(req.addr, plane) == 0) begin
      errors++;
      $error("fill at %h outside every plane", req.addr);
      return;
    end
    for (int row = 0; row < int'(req.rows); row++) begin
      for (int w = 0; w < int'(req.words); w++) begin
        longint offset = longint'(req.addr) - longint'(plane.base) + longint'(row) * longint'(req.pitch)
            + longint'(w) * WORD_BYTES;
        longint plane_row = offset / longint'(plane.pitch);
        longint column = offset % longint'(plane.pitch);
        longint row_bytes = ((longint'(plane.width) << plane.bpp_log) + 31) / 32 * 32;
        if (plane_row >= longint'(plane.height) || column >= row_bytes) begin
          errors++;
          $error("fill at %h row %0d word %0d reads outside the plane", req.addr, row, w);
        end
      end
    end
    if (req.pitch != plane.pitch) begin
      errors++;
      $error("fill at %h with pitch %0d, plane pitch %0d", req.addr, req.pitch, plane.pitch);
    end
  endtask

  function automatic afl_fill_data_t make_beat(input fill_entry_t entry);
    afl_fill_data_t beat;
    int words = int'(entry.req.words);
    int word_number = int'(entry.beat) / Halves;
    int half = int'(entry.beat) % Halves;
    int row = word_number / words;
    int column = word_number % words;
    logic [ADDR_W-1:0] addr = entry.req.addr + ADDR_W'(row) * ADDR_W'(entry.req.pitch)
        + ADDR_W'(column * WORD_BYTES + half * BeatBytes);
    beat = '0;
    for (int b = 0; b < BeatBytes; b++) beat.data[8*b+:8] = mem_byte(addr + ADDR_W'(b));
    beat.set = entry.req.set;
    beat.way = entry.req.way;
    beat.word = 3'(row * (1 << words_log2(entry.req.shape)) + column);
    beat.half = half == 1;
    beat.line_done = int'(entry.beat) == int'(entry.req.words) * int'(entry.req.rows) * Halves - 1;
    beat.err = $urandom_range(0, 99) < 2;
    return beat;
  endfunction

  always @(posedge clk) begin
    if (rst_n && fill.req_valid && fill.req_ready) begin
      fill_entry_t entry;
      entry.req   = fill.req;
      entry.start = 32'(cycle + $urandom_range(4, fill_latency_max));
      entry.beat  = '0;
      check_fill(fill.req);
      fills.push_back(entry);
      fill_count++;
    end
  end

  always @(negedge clk) begin
    fill.req_ready  = rst_n && $urandom_range(0, 99) < fill_ready_rate;
    fill.data_valid = 1'b0;
    if (rst_n) begin
      automatic int pick = -1;
      if (half_pending) begin
        pick = half_entry;
      end else if ($urandom_range(0, 99) < 80) begin
        automatic int ready_entries[$];
        foreach (fills[i]) if (int'(fills[i].start) <= cycle) ready_entries.push_back(i);
        if (ready_entries.size() != 0) begin
          pick = ready_entries[$urandom_range(0, ready_entries.size()-1)];
        end
      end
      if (pick >= 0) begin
        fill.data = make_beat(fills[pick]);
        fill.data_valid = 1'b1;
        fills[pick].beat++;
        half_pending = Halves > 1 && !half_pending;
        half_entry   = pick;
        if (fill.data.line_done) fills.delete(pick);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Requests and responses
  // ---------------------------------------------------------------------------
  afl_fp_data_t expected[$];
  int out_ready_rate;
  int req_rate;
  int outputs;
  int last_output_cycle;

  always @(negedge clk) begin
    fp_data.ready = rst_n && $urandom_range(0, 99) < out_ready_rate;
  end

  always @(posedge clk) begin
    if (rst_n && fp_data.valid && fp_data.ready) begin
      afl_fp_data_t want;
      outputs++;
      last_output_cycle = cycle;
      if (expected.size() == 0) begin
        errors++;
        $error("footprint with nothing requested");
      end else begin
        want = expected.pop_front();
        if (fp_data.data.nofetch != want.nofetch || fp_data.data.slot != want.slot
            || fp_data.data.plane != want.plane || fp_data.data.rec != want.rec) begin
          errors++;
          $error("footprint %0d: record or order differs (slot %0d plane %0d, want %0d %0d)",
                 outputs, fp_data.data.slot, fp_data.data.plane, want.slot, want.plane);
        end else if (!want.nofetch && fp_data.data.data != want.data) begin
          errors++;
          if (errors < 10) begin
            for (int p = 0; p < FP_PIXELS; p++) begin
              if (fp_data.data.data[64*p+:64] != want.data[64*p+:64]) begin
                $display("  pixel row %0d col %0d: %h want %h", p / 8, p % 8,
                         fp_data.data.data[64*p+:64], want.data[64*p+:64]);
              end
            end
          end
          $error("footprint %0d (slot %0d plane %0d): pixel data differs", outputs, want.slot,
                 want.plane);
        end
      end
    end
  end

  task automatic send(input afl_fp_req_t req);
    while ($urandom_range(
        0, 99
    ) >= req_rate) begin
      fp_req.valid = 1'b0;
      @(negedge clk);
    end
    fp_req.valid = 1'b1;
    fp_req.data  = req;
    expected.push_back(model(req));
    @(posedge clk);
    while (!fp_req.ready) @(posedge clk);
    @(negedge clk);
    fp_req.valid = 1'b0;
  endtask

  // A random window of a random enabled slot's plane; `near` keeps it close
  // to the slot's previous window so that lines are reused.
  int last_x[DESC_SLOTS];
  int last_y[DESC_SLOTS];

  function automatic afl_fp_req_t random_req(input int slot, input int near);
    afl_fp_req_t req;
    plane_t plane;
    int w;
    int h;
    req = '0;
    req.slot = SLOT_W'(slot);
    req.plane = PLANE_W'($urandom_range(0, plane_total[slot] - 1));
    plane = planes[slot][req.plane];
    w = int'(plane.width);
    h = int'(plane.height);
    req.nofetch = $urandom_range(0, 99) < 8;
    for (int i = 0; i < FP_REC_W / 32; i++) req.rec[32*i+:32] = $urandom();
    if ($urandom_range(0, 99) < 60) begin
      req.clamp.x0 = '0;
      req.clamp.y0 = '0;
      req.clamp.x1 = COORD_W'(w);
      req.clamp.y1 = COORD_W'(h);
    end else begin
      req.clamp.x0 = COORD_W'($urandom_range(0, w - 1));
      req.clamp.x1 = COORD_W'($urandom_range(int'(req.clamp.x0) + 1, w));
      req.clamp.y0 = COORD_W'($urandom_range(0, h - 1));
      req.clamp.y1 = COORD_W'($urandom_range(int'(req.clamp.y0) + 1, h));
    end
    if (near != 0) begin
      last_x[slot] = last_x[slot] + $urandom_range(0, 9) - 1;
      if ($urandom_range(0, 9) == 0) last_y[slot] = last_y[slot] + $urandom_range(0, 6) - 2;
      if (last_x[slot] > w + 4) begin
        last_x[slot] = -6;
        last_y[slot] = last_y[slot] + 5;
      end
      if (last_y[slot] > h + 2) last_y[slot] = -3;
    end else begin
      last_x[slot] = $urandom_range(0, w + 12) - 10;
      last_y[slot] = $urandom_range(0, h + 8) - 6;
    end
    req.x = (COORD_W + 1)'(last_x[slot]);
    req.y = (COORD_W + 1)'(last_y[slot]);
    return req;
  endfunction

  task automatic drain();
    int start = cycle;
    while (expected.size() != 0) begin
      @(posedge clk);
      if (cycle - start > 200_000) begin
        $fatal(1, "tb_afl_src_cache: %0d footprints never came", expected.size());
      end
    end
    repeat (20) @(negedge clk);
    if (fills.size() != 0) begin
      errors++;
      $error("%0d fills left unanswered", fills.size());
    end
  endtask

  task automatic run_requests(input int count, input int slots[$]);
    for (int n = 0; n < count; n++) begin
      int slot = slots[$urandom_range(0, slots.size()-1)];
      send(random_req(slot, int'($urandom_range(0, 99) < 75)));
    end
  endtask

  function automatic int ways_of(input afl_line_shape_e shape);
    int count = 0;
    for (int w = 0; w < CACHE_WAYS; w++) count += int'(u_dut.shape_ways[shape[1:0]][w]);
    return count;
  endfunction

  afl_format_e formats[$] = '{
      FMT_A8R8G8B8,
      FMT_FP16_RGBA,
      FMT_Y8_UV8_420,
      FMT_Y10_UV10_420,
      FMT_Y8_U8_V8_420,
      FMT_Y10_U10_V10_444,
      FMT_Y16_VU16_422,
      FMT_A2R10G10B10
  };

  // ---------------------------------------------------------------------------
  // Jobs
  // ---------------------------------------------------------------------------
  // Several surfaces and shapes; slot 1 reads slot 0's surface under the same ids
  task automatic job_mixed(input int count);
    int slots[$];
    clear_job();
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (s == 1) begin
        cfg.cfg.slot[1] = cfg.cfg.slot[0];
        planes[1] = planes[0];
        plane_total[1] = plane_total[0];
        slot_on[1] = 1'b1;
        cfg.surface_id[1] = cfg.surface_id[0];
      end else begin
        set_slot(s, formats[$urandom_range(0, formats.size()-1)], afl_line_shape_e'($urandom_range(
                 0, 3)), ADDR_W'('h10_0000_0000) + ADDR_W'(s) * ADDR_W'('h100_0000), $urandom_range(
                 17, 300), $urandom_range(9, 90), $urandom_range(0, 3));
      end
      slots.push_back(s);
    end
    start_job();
    run_requests(count, slots);
    drain();
  endtask

  // One shape with many streams and one with a single stream, which gets one way
  task automatic job_one_way(input int count);
    int slots[$];
    clear_job();
    for (int s = 0; s < NUM_SLOTS - 1; s++) begin
      set_slot(s, FMT_Y8_U8_V8_420, LINE_64X4,
               ADDR_W'('h20_0000_0000) + ADDR_W'(s) * ADDR_W'('h100_0000), $urandom_range(40, 200),
               $urandom_range(20, 60), 0);
      slots.push_back(s);
    end
    set_slot(NUM_SLOTS - 1, FMT_A8R8G8B8, afl_line_shape_e'(3 * $urandom_range(0, 1)),
             ADDR_W'('h28_0000_0000), $urandom_range(100, 400), $urandom_range(20, 60), 1);
    for (int n = 0; n < 2 * NUM_SLOTS; n++) slots.push_back(NUM_SLOTS - 1);
    start_job();
    repeat (40) @(negedge clk);
    if (ways_of(cfg.cfg.slot[NUM_SLOTS-1].fmt.line_shape) != 1) begin
      errors++;
      $error("one-way job: the single stream's shape has %0d ways", ways_of(
             cfg.cfg.slot[NUM_SLOTS-1].fmt.line_shape));
    end
    run_requests(count, slots);
    drain();
  endtask

  // Two slots on one base with different padded widths and different ids
  task automatic job_shared_base(input int count);
    int slots[$] = '{0, 1};
    clear_job();
    set_slot(0, FMT_A8R8G8B8, LINE_128X2, ADDR_W'('h30_0000_0000), 120, 40, 2);
    set_slot(1, FMT_A8R8G8B8, LINE_128X2, ADDR_W'('h30_0000_0000), 90, 40, 0);
    planes[1][0].pitch = planes[0][0].pitch;
    cfg.cfg.slot[1].plane_pitch[0] = planes[0][0].pitch;
    start_job();
    run_requests(count, slots);
    drain();
  endtask

  // Hits at full rate: one footprint per clock
  task automatic job_throughput();
    int slots[$] = '{0};
    int first;
    int start_outputs;
    afl_fp_req_t req;
    clear_job();
    set_slot(0, FMT_A8R8G8B8, LINE_64X4, ADDR_W'('h40_0000_0000), 64, 16, 0);
    start_job();
    req = '0;
    req.clamp.x1 = COORD_W'(64);
    req.clamp.y1 = COORD_W'(16);
    for (int y = 0; y < 16; y += 4) begin
      for (int x = 0; x < 64; x += 4) begin
        req.x = (COORD_W + 1)'(x);
        req.y = (COORD_W + 1)'(y);
        send(req);
      end
    end
    drain();
    req_rate = 100;
    out_ready_rate = 100;
    start_outputs = outputs;
    first = cycle;
    for (int n = 0; n < 400; n++) begin
      req.x = (COORD_W + 1)'((4 * n) % 57);
      req.y = (COORD_W + 1)'((n / 15) % 12);
      fp_req.valid = 1'b1;
      fp_req.data = req;
      expected.push_back(model(req));
      @(posedge clk);
      while (!fp_req.ready) @(posedge clk);
      @(negedge clk);
    end
    fp_req.valid = 1'b0;
    drain();
    if (last_output_cycle - first > 400 + 40) begin
      errors++;
      $error("400 hits took %0d cycles", last_output_cycle - first);
    end
    $display("throughput: %0d footprints in %0d cycles", outputs - start_outputs,
             last_output_cycle - first);
  endtask

  initial begin
    cycle = 0;
    errors = 0;
    outputs = 0;
    half_pending = 1'b0;
    half_entry = 0;
    fill_count = 0;
    fill_ready_rate = 70;
    fill_latency_max = 60;
    out_ready_rate = 70;
    req_rate = 80;
    rst_n = 1'b0;
    cfg.cfg = afl_desc_t'(0);
    cfg.job_start = 1'b0;
    cfg.job_active = 1'b0;
    cfg.stop = 1'b0;
    cfg.surface_id = '0;
    fp_req.valid = 1'b0;
    fp_req.data = '0;
    fill.data_valid = 1'b0;
    fill.data = '0;
    foreach (last_x[s]) begin
      last_x[s] = 0;
      last_y[s] = 0;
    end
    repeat (16) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int job = 0; job < 3; job++) begin
      out_ready_rate   = $urandom_range(40, 100);
      fill_latency_max = $urandom_range(10, 200);
      job_mixed(1500);
      $display("mixed job %0d: %0d footprints, %0d fills", job, outputs, fill_count);
    end
    out_ready_rate = 60;
    job_one_way(2000);
    $display("one-way job: %0d footprints, %0d fills", outputs, fill_count);
    job_shared_base(1000);
    $display("shared-base job: %0d footprints, %0d fills", outputs, fill_count);
    job_throughput();

    if (errors != 0) begin
      $fatal(1, "tb_afl_src_cache: %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
