// Unit test of the unpack and chroma upsampler followed by the resampler,
// fed with footprints cut from random source images in every RGB format
module tb_afl_srcpath;
  import afl_pkg::*;
  import afl_src_pkg::*;

  // Clocks from the first request to the first output of the whole path,
  // the resampler's output register included
  localparam int FillCycles = 31;
  localparam int unsigned TimeoutCycles = 1_000_000;
  localparam int unsigned Jobs = 8;
  localparam int unsigned ItemsPerJob = 1500;
  localparam int unsigned ImageW = 48;
  localparam int unsigned ImageH = 20;
  localparam int unsigned PixelW = FP_PIXEL_BYTES * 8;

  logic clk;
  logic rst_n;

  afl_cfg_if cfg (.clk(clk));
  afl_status_if status (.clk(clk));
  afl_tbl_wr_if tbl (.clk(clk));
  afl_stream_if #(.T(afl_fp_data_t)) fp_s (.clk(clk));
  afl_stream_if #(.T(afl_fp_comp_t)) comp_s (.clk(clk));
  afl_stream_if #(.T(afl_src_quad_t)) quad_s (.clk(clk));
  afl_stream_if #(.T(afl_strip_item_t)) item_s (.clk(clk));
  afl_fp16_warn_t strip_warn;

  afl_unpack_cups u_unpack (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .fp_in     (fp_s),
      .comp_out  (comp_s),
      .status    (status),
      .strip_warn(strip_warn)
  );

  afl_resampler u_resampler (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .comp_in   (comp_s),
      .strip_in  (item_s),
      .quad_out  (quad_s),
      .tbl       (tbl),
      .strip_warn(strip_warn)
  );

  // Every pass here runs on the footprint path, so the item stream is an
  // endless run of markers
  assign item_s.valid = 1'b1;
  assign item_s.data  = afl_strip_item_t'({1'b1, ($bits(afl_strip_item_t) - 1)'(0)});

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Source images, one per slot
  logic [PixelW-1:0] image[NUM_SLOTS][ImageH][ImageW];
  afl_quad_pix_t expected[$];
  afl_fp16_warn_t warn_expected[$];
  afl_fp16_warn_t warn_seen;
  int warnings;
  int errors;
  int cycle;
  int items;
  int in_rate;
  int out_rate;

  const
  afl_format_e
  Formats[6] = '{
      FMT_A8R8G8B8,
      FMT_A8B8G8R8,
      FMT_B8G8R8A8,
      FMT_R8G8B8A8,
      FMT_A2R10G10B10,
      FMT_FP16_RGBA
  };

  // Component models
  function automatic logic [15:0] from8(input logic [7:0] v, input bit replicate);
    return replicate ? 16'(v) * 16'd257 : {v, 8'h00};
  endfunction

  function automatic logic [15:0] from10(input logic [9:0] v, input bit replicate);
    return replicate ? 16'((int'(v) << 6) | (int'(v) >> 4)) : 16'(int'(v) << 6);
  endfunction

  function automatic logic [15:0] from2(input logic [1:0] v, input bit replicate);
    return replicate ? 16'(v) * 16'h5555 : 16'(int'(v) << 14);
  endfunction

  function automatic logic [15:0] fp16(input logic [15:0] v, input afl_fp16_mode_e mode,
                                       inout afl_fp16_warn_t warn);
    bit is_inf;
    bit is_nan;
    is_inf = v[14:10] == 5'h1F && v[9:0] == 0;
    is_nan = v[14:10] == 5'h1F && v[9:0] != 0;
    warn.nan |= is_nan;
    warn.pos_inf |= is_inf && !v[15];
    warn.neg_inf |= is_inf && v[15];
    if (mode == FP16_SET_ZERO && (is_inf || is_nan)) return 16'h0000;
    if (mode == FP16_CLIP && is_nan) return 16'h0000;
    if (mode == FP16_CLIP && is_inf) return v[15] ? 16'hFBFF : 16'h7BFF;
    return v;
  endfunction

  function automatic afl_pixel_t unpack(input logic [PixelW-1:0] b, input int unsigned slot,
                                        inout afl_fp16_warn_t warn);
    afl_slot_cfg_t s;
    bit rep;
    afl_pixel_t p;
    s   = cfg.cfg.slot[slot];
    rep = s.ctrl.bit_pad_mode != BIT_PAD_ZERO;
    case (s.fmt.pixel_format)
      FMT_A8R8G8B8:
      p = '{from8(b[31:24], rep), from8(b[7:0], rep), from8(b[15:8], rep), from8(b[23:16], rep)};
      FMT_A8B8G8R8:
      p = '{from8(b[31:24], rep), from8(b[23:16], rep), from8(b[15:8], rep), from8(b[7:0], rep)};
      FMT_B8G8R8A8:
      p = '{from8(b[7:0], rep), from8(b[31:24], rep), from8(b[23:16], rep), from8(b[15:8], rep)};
      FMT_R8G8B8A8:
      p = '{from8(b[7:0], rep), from8(b[15:8], rep), from8(b[23:16], rep), from8(b[31:24], rep)};
      FMT_A2R10G10B10:
      p = '{
          from2(b[31:30], rep),
          from10(b[9:0], rep),
          from10(b[19:10], rep),
          from10(b[29:20], rep)
      };
      default: begin
        p[0] = fp16(b[15:0], s.ctrl.fp16_mode, warn);
        p[1] = fp16(b[31:16], s.ctrl.fp16_mode, warn);
        p[2] = fp16(b[47:32], s.ctrl.fp16_mode, warn);
        p[3] = fp16(b[63:48], s.ctrl.fp16_mode, warn);
      end
    endcase
    return p;
  endfunction

  // Job configuration and images
  task automatic configure();
    afl_desc_t desc;
    desc = afl_desc_t'(0);
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      desc.slot[slot].ctrl.enable = 1'b1;
      desc.slot[slot].ctrl.geo_mode = GEO_SCALE;
      desc.slot[slot].fmt.pixel_format = Formats[$urandom_range(0, 5)];
      desc.slot[slot].ctrl.bit_pad_mode = afl_bit_pad_e'($urandom_range(0, 2));
      desc.slot[slot].ctrl.fp16_mode = afl_fp16_mode_e'($urandom_range(0, 2));
      for (int y = 0; y < ImageH; y++) begin
        for (int x = 0; x < ImageW; x++) begin
          logic [PixelW-1:0] value;
          value = {$urandom(), $urandom()};
          if (desc.slot[slot].fmt.pixel_format == FMT_FP16_RGBA && $urandom_range(0, 19) == 0) begin
            value[16*$urandom_range(0, 3)+:16] = {1'($urandom()), 5'h1F, 10'($urandom_range(0, 1))};
          end
          image[slot][y][x] = value;
        end
      end
    end
    cfg.cfg = desc;
  endtask

  // A random item and its expected quad
  task automatic make_item(output afl_fp_data_t item);
    afl_src_rec_t rec;
    afl_quad_t quad;
    afl_quad_pix_t want;
    int unsigned slot;
    int unsigned box_x0;
    int unsigned box_x1;
    int unsigned box_y0;
    int unsigned box_y1;
    int unsigned window_x;
    int unsigned window_y;
    int unsigned quad_x;
    bit nofetch;
    afl_fp16_warn_t item_warn;

    slot = $urandom_range(0, NUM_SLOTS - 1);
    nofetch = $urandom_range(0, 9) == 0;
    quad = '0;
    quad.tile_x = 16'($urandom_range(0, 4000));
    quad.tile_y = 16'($urandom_range(0, 4000));
    box_x0 = $urandom_range(0, TILE_W - 1);
    box_x1 = $urandom_range(box_x0 + 1, TILE_W);
    box_y0 = $urandom_range(0, TILE_H - 1);
    box_y1 = $urandom_range(box_y0 + 1, TILE_H);
    quad.tile_box.x0 = quad.tile_x + 16'(box_x0);
    quad.tile_box.x1 = quad.tile_x + 16'(box_x1);
    quad.tile_box.y0 = quad.tile_y + 16'(box_y0);
    quad.tile_box.y1 = quad.tile_y + 16'(box_y1);
    quad_x = $urandom_range(int'(quad.tile_box.x0) / PPC, (int'(quad.tile_box.x1) - 1) / PPC);
    quad.x = 16'(quad_x * PPC);
    quad.y = quad.tile_y + 16'($urandom_range(box_y0, box_y1 - 1));
    for (int lane = 0; lane < PPC; lane++) begin
      int unsigned x = quad_x * PPC + lane;
      quad.lanes[lane] = x >= quad.tile_box.x0 && x < quad.tile_box.x1 && $urandom_range(0, 7) != 0;
      quad.fill[lane] = quad.lanes[lane] && $urandom_range(0, 7) == 0;
    end
    quad.slot = SLOT_W'(slot);
    quad.pass_end = 1'($urandom());
    quad.tile_first = 1'($urandom());
    quad.tile_last = 1'($urandom());
    quad.background = nofetch && $urandom_range(0, 1) == 1;
    if (quad.background) begin
      quad.lanes = '0;
      quad.fill  = '0;
    end

    rec = '0;
    rec.dest = dest_pack(quad);
    // Scale mode: one request per quad, serving the lanes that take source data
    rec.plan.part_lanes = quad.lanes & ~quad.fill;
    rec.plan.part_last = 1'b1;
    for (int lane = 0; lane < PPC; lane++) begin
      rec.plan.col[lane] = FP_COL_W'($urandom_range(0, FP_COLS - 1));
      rec.plan.row[lane] = FP_ROW_W'($urandom_range(0, FP_ROWS - 1));
      rec.plan.phase_x[lane] = PHASE_W'($urandom());
      rec.plan.phase_y[lane] = PHASE_W'($urandom());
    end
    // Scale mode: one request per quad, serving every lane that reads the source
    rec.plan.part_last = 1'b1;
    rec.plan.part_lanes = quad.lanes & ~quad.fill;

    window_x = $urandom_range(0, ImageW - FP_COLS);
    window_y = $urandom_range(0, ImageH - FP_ROWS);
    item = '0;
    item.nofetch = nofetch;
    item.slot = SLOT_W'(slot);
    item.rec = rec;
    for (int row = 0; row < FP_ROWS; row++) begin
      for (int col = 0; col < FP_COLS; col++) begin
        item.data[PixelW*(FP_COLS*row+col)+:PixelW] =
            nofetch ? {$urandom(), $urandom()} : image[slot][window_y+row][window_x+col];
      end
    end

    // Expected quad
    want = '0;
    want.quad = quad;
    item_warn = '0;
    if (!nofetch) begin
      for (int lane = 0; lane < PPC; lane++) begin
        afl_fp16_warn_t lane_warn;
        afl_pixel_t tap;
        lane_warn = '0;
        tap = unpack(
            image[slot][window_y+int'(rec.plan.row[lane])][window_x+int'(rec.plan.col[lane])],
            slot,
            lane_warn
        );
        // Only lanes that use source data raise warnings
        if (quad.lanes[lane] && !quad.fill[lane]) begin
          item_warn |= lane_warn;
        end
        // 1-tap filters pass the tap unchanged; unserved lanes leave as zero
        want.pixel[lane] = rec.plan.part_lanes[lane] ? tap : '0;
      end
    end
    expected.push_back(want);
    if (item_warn != '0) begin
      warn_expected.push_back(item_warn);
    end
  endtask

  // Monitor
  always @(posedge clk) begin
    if (rst_n) begin
      if (status.warn_unpack != '0) begin
        warnings++;
        warn_seen |= status.warn_unpack;
        if (warn_expected.size() == 0) begin
          errors++;
          $error("srcpath: warning %b with none expected", status.warn_unpack);
        end else if (status.warn_unpack !== warn_expected[0]) begin
          errors++;
          $error("srcpath: warning %b, expected %b", status.warn_unpack, warn_expected[0]);
          void'(warn_expected.pop_front());
        end else begin
          void'(warn_expected.pop_front());
        end
      end
      if (quad_s.valid && quad_s.ready) begin
        items++;
        if (expected.size() == 0) begin
          errors++;
          $error("srcpath: quad with nothing expected");
        end else begin
          afl_quad_pix_t want_narrow;
          afl_src_quad_t want;
          want_narrow = expected.pop_front();
          want.quad   = want_narrow.quad;
          for (int lane = 0; lane < PPC; lane++) begin
            want.pixel[lane] = src_pixel_widen(want_narrow.pixel[lane]);
          end
          if (quad_s.data !== want) begin
            errors++;
            if (errors < 10) begin
              $error("srcpath: quad %0d\n got  %p\n want %p", items, quad_s.data, want);
            end
          end
        end
      end
    end
  end

  // Output pacing
  always @(negedge clk) begin
    quad_s.ready = $urandom_range(0, 99) < out_rate;
  end

  // Scaler table writes, only stored in this round
  task automatic write_table();
    @(negedge clk);
    tbl.valid = 1'b1;
    tbl.table_id = TABLE_SCALER;
    tbl.slot = SLOT_W'($urandom_range(0, NUM_SLOTS - 1));
    tbl.header = 1'b0;
    tbl.index = TABLE_INDEX_W'($urandom_range(0, 255));
    tbl.data = {$urandom(), $urandom()};
    @(negedge clk);
    tbl.valid = 1'b0;
  endtask

  task automatic run_job(output int cycles, output int outputs);
    int start_items;
    int start_cycle;
    configure();
    for (int row = 0; row < 4; row++) begin
      write_table();
    end
    start_items = items;
    start_cycle = cycle;
    @(negedge clk);
    for (int count = 0; count < ItemsPerJob; count++) begin
      afl_fp_data_t item;
      make_item(item);
      while ($urandom_range(
          0, 99
      ) >= in_rate) begin
        fp_s.valid = 1'b0;
        @(negedge clk);
      end
      fp_s.valid = 1'b1;
      fp_s.data  = item;
      @(posedge clk);
      while (!fp_s.ready) begin
        @(posedge clk);
      end
      @(negedge clk);
    end
    fp_s.valid = 1'b0;
    while (expected.size() != 0) begin
      @(posedge clk);
    end
    cycles  = cycle - start_cycle;
    outputs = items - start_items;
    repeat (4) @(posedge clk);
  endtask

  always @(posedge clk) begin
    cycle++;
  end

  // Watchdog
  initial begin
    repeat (TimeoutCycles) @(posedge clk);
    $fatal(1, "tb_afl_srcpath: watchdog expired");
  end

  initial begin
    errors = 0;
    cycle = 0;
    items = 0;
    in_rate = 100;
    out_rate = 100;
    warnings = 0;
    warn_seen = '0;
    fp_s.valid = 1'b0;
    fp_s.data = '0;
    tbl.valid = 1'b0;
    tbl.table_id = TABLE_SCALER;
    tbl.slot = '0;
    tbl.header = 1'b0;
    tbl.index = '0;
    tbl.data = '0;
    cfg.cfg = afl_desc_t'(0);
    cfg.job_start = 1'b0;
    cfg.job_active = 1'b0;
    cfg.stop = 1'b0;
    cfg.surface_id = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    for (int job = 0; job < Jobs; job++) begin
      int cycles;
      int outputs;
      in_rate  = job == 0 ? 100 : $urandom_range(20, 100);
      out_rate = job == 0 ? 100 : $urandom_range(20, 100);
      run_job(cycles, outputs);
      // One output per clock at full rate, after the pipeline fills
      if (job == 0) begin
        $display("full rate: %0d outputs in %0d cycles", outputs, cycles);
      end
      if (job == 0 && cycles > outputs + FillCycles) begin
        errors++;
        $error("%0d outputs took %0d cycles at full rate", outputs, cycles);
      end
    end

    if (warn_expected.size() != 0) begin
      errors++;
      $error("srcpath: %0d warnings missing", warn_expected.size());
    end
    if (errors != 0) begin
      $fatal(1, "tb_afl_srcpath: %0d errors", errors);
    end
    $display("srcpath: %0d quads checked, %0d warnings of kinds %b", items, warnings, warn_seen);
    $display("PASS");
    $finish;
  end

endmodule
