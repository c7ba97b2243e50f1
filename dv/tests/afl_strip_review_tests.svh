// Strip-path review cases: FP16 specials that no live tap reads, and narrow filters at 2:1 and 4:1

// ----------------------------------------------------------------------
// FP16 Inf and NaN placed only where no tap of a covered, unfilled destination pixel reads: source
// rows and columns between the taps, under cleared lanes, under filled lanes, under a diagonal of
// clear rectangles and outside the sub-frame. Half of the jobs add one +Inf under a live tap. Every
// WARN field is compared with the model.

class afl_strip_fp16_untapped_test extends afl_strip_case_test;
  localparam int unsigned CASES = 10;
  localparam int unsigned SPECIALS = 16;

  function new();
    super.new("strip_fp16_untapped");
  endfunction

  static function int pixel_key(int column, int row);
    return row * 65536 + column;
  endfunction

  // Source pixels that the taps of destination pixel (x, y) read, after clamping to the box
  static function void add_taps(afl_slot_cfg slot, int x, int y, ref bit taps[int]);
    int along_x;
    int along_y;
    longint px;
    longint py;
    int first_x;
    int first_y;
    int count_x;
    int count_y;
    afl_ref_geom::scale_offsets(slot, x, y, along_x, along_y);
    px = afl_ref_geom::scale_position(slot.src_left, slot.step_x, along_x);
    py = afl_ref_geom::scale_position(slot.src_top, slot.step_y, along_y);
    afl_ref_source::axis_taps(
        int'(px >>> 16), int'((px >> 11) & 31), filter_taps(slot.filter_length_x),
        slot.filter_bypass || slot.filter_length_x == TAPS_1, 1'b0, first_x, count_x);
    afl_ref_source::axis_taps(
        int'(py >>> 16), int'((py >> 11) & 31), filter_taps(slot.filter_length_y),
        slot.filter_bypass || slot.filter_length_y == TAPS_1, 1'b0, first_y, count_y);
    for (int j = 0; j < count_y; j++)
    for (int k = 0; k < count_x; k++)
    taps[pixel_key(
        afl_ref_filter::clamp(
            first_x+k, afl_ref_source::first_column(slot), afl_ref_source::last_column(slot)
        ),
        afl_ref_filter::clamp(
            first_y+j, afl_ref_source::first_row(slot), afl_ref_source::last_row(slot))
    )] = 1'b1;
  endfunction

  // Taps of the slot's live pixels (covered, unfilled, written) and of its other destination pixels
  function void tap_sets(afl_job job, afl_slot_cfg slot, ref bit live[int], ref bit dead[int]);
    int unsigned left;
    int unsigned top;
    int unsigned right;
    int unsigned bottom;
    job.written_box(left, top, right, bottom);
    for (int y = slot.dst_top; y < slot.dst_bottom; y++)
    for (int x = slot.dst_left; x < slot.dst_right; x++) begin
      bit covered = x >= left && x < right && y >= top && y < bottom;
      int along_x;
      int along_y;
      for (int i = 0; i < CLEAR_RECTS; i++)
      if (slot.clear_mask[i] && afl_ref_model::inside_rect(
              x, y, job.clear_left[i], job.clear_top[i], job.clear_right[i], job.clear_bottom[i]
          ))
        covered = 1'b0;
      afl_ref_geom::scale_offsets(slot, x, y, along_x, along_y);
      if (slot.src_mask_fill && afl_ref_source::outside(
              slot,
              afl_ref_geom::scale_position(
                  slot.src_left, slot.step_x, along_x
              ),
              afl_ref_geom::scale_position(
                  slot.src_top, slot.step_y, along_y)
          ))
        covered = 1'b0;
      if (covered) add_taps(slot, x, y, live);
      else add_taps(slot, x, y, dead);
    end
  endfunction

  function void poke_half(afl_slot_cfg slot, int column, int row, int component, bit [15:0] value);
    afl_addr_t address = afl_addr_t'(slot.plane_addr[0] + longint'(row) * slot.plane_pitch[0] +
                                     8 * column + 2 * component);
    sb.image.poke(address, value[7:0]);
    sb.image.poke(afl_addr_t'(address + 1), value[15:8]);
  endfunction

  function afl_job case_job(int unsigned index, output string where);
    afl_job job = output_job($sformatf("fp16 untapped case %0d", index), 72, 40);
    afl_slot_cfg slot = job.slots[0];
    bit flip_x = 1'($urandom_range(1, 0));
    bit flip_y = 1'($urandom_range(1, 0));
    case (index)
      0: begin
        where = "rows and columns between the taps, 1 tap at 2:1";
        strip_layer(job, 0, FMT_RGBA16F, 4, 3, 60, 34, 2.0, 2.0, TAPS_1, TAPS_1, 1'b0, flip_x,
                    flip_y, 2'd0);
      end
      1: begin
        where = "rows and columns between the taps, 2 taps at 4:1";
        strip_layer(job, 0, FMT_RGBA16F, 4, 3, 40, 30, 4.0, 4.0, TAPS_2, TAPS_2, 1'b0, flip_x,
                    flip_y, 2'd0);
      end
      2: begin
        where = "rows between the taps, 5 taps at 2:1 by 1 tap at 4:1, transposed";
        strip_layer(job, 0, FMT_RGBA16F, 4, 3, 60, 34, 2.0, 4.0, TAPS_5, TAPS_1, 1'b1, flip_x,
                    flip_y, 2'd0);
      end
      3: begin
        where = "cleared lanes, 5 taps at 2:1";
        strip_layer(job, 0, FMT_RGBA16F, 2, 2, 66, 36, 2.0, 2.0, TAPS_5, TAPS_5, 1'b0, flip_x,
                    flip_y, 2'd0);
        job.set_clear(0, 10, 4, 24, 16);
        job.set_clear(1, 40, 20, 61, 34);
        slot.clear_mask = 8'h03;
      end
      4: begin
        where = "cleared lanes, 10 taps at 1.5 by 1.25, transposed";
        strip_layer(job, 0, FMT_RGBA16F, 2, 2, 66, 36, 1.5, 1.25, TAPS_10, TAPS_10, 1'b1, flip_x,
                    flip_y, 2'd0);
        job.set_clear(0, 8, 8, 30, 30);
        slot.clear_mask = 8'h01;
      end
      // Fill only happens past the far edge of the rectangle. Each far edge lies more than one
      // past the last column and row a live tap reads, so the filled lanes' taps clamp to an edge
      // column and row that no live tap reads.
      5: begin
        longint unsigned left = (longint'(3) << 16) + 32'hC000;
        longint unsigned top = (longint'(2) << 16) + 32'hD000;
        where = "filled lanes left of and above the window, flipped, 1 tap at 2:1";
        window_layer(job, 0, FMT_RGBA16F, 3, 2, 66, 36, 108, 60, left, top,
                     left + 32'h20000 * 50 + 32'h8000, top + 32'h20000 * 27 + 32'h8000, 32'h20000,
                     32'h20000, TAPS_1, TAPS_1, 1'b0, 1'b1, 1'b1);
        slot.src_mask_fill = 1'b1;
      end
      6: begin
        longint unsigned left = (longint'(3) << 16) + 32'hE666;
        longint unsigned top = (longint'(2) << 16) + 32'hE000;
        where = "filled lanes right of and below the window, 2 taps at 4:1 by 3:1";
        window_layer(job, 0, FMT_RGBA16F, 3, 2, 66, 36, 168, 78, left, top,
                     left + 32'h40000 * 40 + 32'h8000, top + 32'h30000 * 24 - 32'h8000, 32'h40000,
                     32'h30000, TAPS_2, TAPS_2, 1'b0, 1'b0, 1'b0);
        slot.src_mask_fill = 1'b1;
      end
      7: begin
        where = "a diagonal of clear rectangles, 5 taps at 1.5";
        strip_layer(job, 0, FMT_RGBA16F, 2, 1, 68, 38, 1.5, 1.5, TAPS_5, TAPS_5, 1'b0, flip_x,
                    flip_y, 2'd0);
        for (int unsigned k = 0; k < CLEAR_RECTS; k++)
        job.set_clear(k, 4 + 8 * k, 2 + 4 * k, 13 + 8 * k, 9 + 4 * k);
        slot.clear_mask = 8'hFF;
      end
      8: begin
        where = "outside the sub-frame, 5 taps at 2:1";
        strip_layer(job, 0, FMT_RGBA16F, 2, 2, 68, 36, 2.0, 2.0, TAPS_5, TAPS_5, 1'b0, flip_x,
                    flip_y, 2'd0);
        job.subframe_en = 1'b1;
        job.subframe_left = 14;
        job.subframe_top = 8;
        job.subframe_right = 58;
        job.subframe_bottom = 30;
      end
      default: begin
        where = "cleared lanes under bypass with 10 taps at 0.75";
        strip_layer(job, 0, FMT_RGBA16F, 2, 2, 66, 36, 0.75, 0.75, TAPS_10, TAPS_10, 1'b0, flip_x,
                    flip_y, 2'd0);
        slot.filter_bypass = 1'b1;
        job.set_clear(0, 20, 10, 44, 28);
        slot.clear_mask = 8'h01;
      end
    endcase
    slot.fp16_mode = 2'(index % 3);
    job.out_fp16_mode = 2'd0;
    job.filter.filter_override = 1'(index % 2);
    return job;
  endfunction

  // Up to SPECIALS NaN and -Inf values on pixels that only dead taps read (or, for the untapped
  // cases, on any box pixel no live tap reads); returns how many were placed
  function int unsigned place_specials(afl_job job, int unsigned index, bit live_inf);
    afl_slot_cfg slot = job.slots[0];
    bit live[int];
    bit dead[int];
    int candidates[$];
    int key;
    tap_sets(job, slot, live, dead);
    if (index < 3) begin
      for (int row = afl_ref_source::first_row(slot); row <= afl_ref_source::last_row(slot); row++)
      for (
          int column = afl_ref_source::first_column(slot);
          column <= afl_ref_source::last_column(slot);
          column++
      )
      if (!live.exists(pixel_key(column, row))) candidates.push_back(pixel_key(column, row));
    end else if (dead.first(key)) begin
      do if (!live.exists(key)) candidates.push_back(key); while (dead.next(key));
    end
    candidates.shuffle();
    while (candidates.size() > SPECIALS) void'(candidates.pop_back());
    foreach (candidates[i])
    poke_half(slot, candidates[i] % 65536, candidates[i] / 65536, $urandom_range(3, 0),
              $urandom_range(1, 0) ? 16'hFC00 : ($urandom_range(1, 0) ? 16'h7E00 : 16'hFD55));
    if (live_inf && live.first(key)) begin
      int unsigned pick = $urandom_range(live.num() - 1, 0);
      for (int unsigned i = 0; i < pick; i++) void'(live.next(key));
      poke_half(slot, key % 65536, key / 65536, $urandom_range(3, 0), 16'h7C00);
    end
    return candidates.size();
  endfunction

  virtual task run();
    fast_memory();
    for (int unsigned index = 0; index < CASES; index++) begin
      string where;
      afl_job job;
      bit live_inf = index % 2 == 0;
      int unsigned placed;
      int unsigned errors;
      if (!take_case(index, CASES)) continue;
      job = case_job(index, where);
      prepare(job);
      placed = place_specials(job, index, live_inf);
      afl_log::info(name, $sformatf(
                    "%s: %0d specials %s%s, fp16 mode %0d",
                    job.name,
                    placed,
                    where,
                    live_inf ? ", one +Inf under a live tap" : "",
                    job.slots[0].fp16_mode
                    ));
      afl_log::check(placed > 0, name, {job.name, ": no source pixel fits the case"});
      ring(job);
      check_report(job, END_DONE);
      env.mem.wait_idle(10000);
      sb.expect_job(job);

      // the placement must leave the model with only the live +Inf
      afl_log::check(
          sb.model.warn_unpack == (live_inf ? 3'b001 : 3'b000), name, $sformatf(
          "%s: the model sees UNPACK %03b from the placed values", job.name, sb.model.warn_unpack));
      check_warn_fields(job);
      check_irq(IRQ_DONE);
      errors = afl_log::error_count;
      sb.check(job.name);
      if (afl_log::error_count != errors) resync(job);
    end
  endtask
endclass

// ----------------------------------------------------------------------
// One ARGB8 layer with 1 and 2 taps at 2:1 and 4:1 from a 512x256 source. Each job prints its
// rate beside the read-bus bound of the rows its taps read and the bound if every source row is
// read. A job still running at four times the every-row bound's time is aborted and fails.

class afl_perf_scale_narrow_test extends afl_strip_test;
  localparam int unsigned SOURCE_WIDTH = 512;
  localparam int unsigned SOURCE_HEIGHT = 256;
  localparam real BEAT_SHARE = 0.75;

  function new();
    super.new("perf_scale_narrow");
    watchdog_cycles = 12000000;
  endfunction

  function afl_job frame(string job_name, bit [1:0] length, int unsigned ratio);
    afl_job job = output_job(job_name, SOURCE_WIDTH / ratio, SOURCE_HEIGHT / ratio, FMT_A8R8G8B8);
    afl_slot_cfg slot = job.slots[0];
    job.alpha_fill_mode = FILL_OPAQUE;
    job.filter.filter_override = 1'b0;
    job.make_layer(0, FMT_A8R8G8B8, SOURCE_WIDTH + 4, SOURCE_HEIGHT + 4, 2, 2, 0, 0,
                   SOURCE_WIDTH / ratio, SOURCE_HEIGHT / ratio);
    slot.src_right = (2 + SOURCE_WIDTH) << 16;
    slot.src_bottom = (2 + SOURCE_HEIGHT) << 16;
    slot.step_x = 32'(ratio << 16);
    slot.step_y = 32'(ratio << 16);
    slot.geo_mode = GEO_SCALE;
    slot.filter_mode = FILTER_POLYPHASE;
    slot.filter_bypass = 1'b0;
    slot.filter_length_x = length;
    slot.filter_length_y = length;
    slot.line_shape = 3'd3;
    slot.geom.pxlg_clamp = 1'b1;
    return job;
  endfunction

  virtual task run();
    bit [1:0] lengths[4] = '{TAPS_1, TAPS_1, TAPS_2, TAPS_2};
    int unsigned ratios[4] = '{2, 4, 2, 4};
    int unsigned ppc = AFL_DW_BYTES / 8;
    slow_memory();
    env.mem.awready_stall_pct = 10;
    env.mem.wready_stall_pct  = 10;
    foreach (ratios[r]) begin
      int unsigned taps = filter_taps(lengths[r]);
      string figure = $sformatf("scale_narrow_%0dtap_%0dto1", taps, ratios[r]);
      afl_job job = frame(figure, lengths[r], ratios[r]);
      int unsigned pixels = (SOURCE_WIDTH / ratios[r]) * (SOURCE_HEIGHT / ratios[r]);
      real row_bytes = 4.0 * real'(ratios[r]);
      real bound = real'(AFL_DW_BYTES) * BEAT_SHARE / (row_bytes * real'(taps));
      real every_row = real'(AFL_DW_BYTES) * BEAT_SHARE / (row_bytes * real'(ratios[r]));
      longint unsigned cycles;
      real done_share;
      bit completed;
      real rate;
      if (bound > real'(ppc)) bound = real'(ppc);
      prepare(job);
      afl_strip_timer::run(this, job, figure, longint'($rtoi(4.0 * real'(pixels) / every_row)),
                           cycles, done_share, completed);
      if (completed) finish_job(job);
      rate = cycles == 0 ? 0.0 : done_share * real'(pixels) / real'(cycles);
      env.perf.report({figure, "_pixels_per_clock"}, rate);
      env.perf.report({figure, "_bus_bound"}, bound);
      env.perf.report({figure, "_every_row_bound"}, every_row);
      afl_log::info(name, $sformatf(
                    "%s: %0.3f pixels per clock, read-bus bound %0.3f (%0.3f if every row is read)",
                    figure,
                    rate,
                    bound,
                    every_row
                    ));
      afl_log::check(completed, name, {figure, ": aborted at four times the every-row time"});
    end
  endtask
endclass
