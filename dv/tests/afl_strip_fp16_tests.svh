// Strip-path FP16 warnings at the reach of the taps

// ----------------------------------------------------------------------
// FP16 Inf and NaN on the last source column and row that a tap of a live destination pixel reads,
// and on the column and row one past it, at whichever end of the source box the live taps stop
// short of its edge. Clear rectangles or the sub-frame cut the destination on all four sides so
// that both ends are inside the box. Odd jobs swap the kinds, so every placement is seen once as a
// warning and once as silence. Every WARN field and the image are compared with the model.

class afl_strip_fp16_reach_test extends afl_strip_case_test;
  localparam int unsigned LAYOUTS = 7;
  localparam int unsigned CASES = 2 * LAYOUTS;
  localparam bit [15:0] POSITIVE_INF = 16'h7C00;
  localparam bit [15:0] NEGATIVE_INF = 16'hFC00;
  localparam bit [15:0] QUIET_NAN = 16'h7E00;

  function new();
    super.new("strip_fp16_reach");
  endfunction

  // Source pixels read by the taps of covered, unfilled destination pixels
  function void live_taps(afl_job job, afl_slot_cfg slot, ref bit live[int]);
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
      if (covered) afl_strip_fp16_untapped_test::add_taps(slot, x, y, live);
    end
  endfunction

  function void poke_half(afl_slot_cfg slot, int column, int row, int component, bit [15:0] value);
    afl_addr_t address = afl_addr_t'(slot.plane_addr[0] + longint'(row) * slot.plane_pitch[0] +
                                     8 * column + 2 * component);
    sb.image.poke(address, value[7:0]);
    sb.image.poke(afl_addr_t'(address + 1), value[15:8]);
  endfunction

  // Destination pixels to cut so that taps with this step stay inside the source box
  static function int unsigned cut_for(real ratio);
    return int'($ceil(8.0 / ratio)) + $urandom_range(2, 0);
  endfunction

  function afl_job case_job(int unsigned index, output string where);
    string layouts[LAYOUTS] = '{
        "10 taps at 1.5x up",
        "10 taps at 2:1",
        "2 taps at 2x up",
        "2 taps at 2:1",
        "transposed, 10 taps at 2:1 by 2 taps at 1.5x up",
        "sub-frame edges, 10 taps at 2:1 by 2 taps at 2x up",
        "sub-frame edges, transposed, 2 taps at 2:1 by 10 taps at 1.5x up"
    };
    real ratios_x[LAYOUTS] = '{0.667, 2.0, 0.5, 2.0, 2.0, 2.0, 2.0};
    real ratios_y[LAYOUTS] = '{0.667, 2.0, 0.5, 2.0, 0.667, 0.5, 0.667};
    bit [1:0] lengths_x[LAYOUTS] = '{TAPS_10, TAPS_10, TAPS_2, TAPS_2, TAPS_10, TAPS_10, TAPS_2};
    bit [1:0] lengths_y[LAYOUTS] = '{TAPS_10, TAPS_10, TAPS_2, TAPS_2, TAPS_2, TAPS_2, TAPS_10};
    bit transposed[LAYOUTS] = '{0, 0, 0, 0, 1, 0, 1};
    bit cut_by_subframe[LAYOUTS] = '{0, 0, 0, 0, 0, 1, 1};
    int unsigned layout = index % LAYOUTS;
    afl_job job = output_job($sformatf("fp16 reach case %0d", index), 76, 60);
    afl_slot_cfg slot = job.slots[0];
    bit flip_x = 1'($urandom_range(1, 0));
    bit flip_y = 1'($urandom_range(1, 0));
    real ratio_x = ratios_x[layout];
    real ratio_y = ratios_y[layout];
    bit transpose = transposed[layout];
    int unsigned cut_across;
    int unsigned cut_down;
    int unsigned dst_left = 2;
    int unsigned dst_top = 2;
    int unsigned dst_right = 74;
    int unsigned dst_bottom = 58;
    where = layouts[layout];
    strip_layer(job, 0, FMT_RGBA16F, dst_left, dst_top, dst_right - dst_left, dst_bottom - dst_top,
                ratio_x, ratio_y, lengths_x[layout], lengths_y[layout], transpose, flip_x, flip_y,
                2'd0);

    // Transpose walks source X down the destination
    cut_across = cut_for(transpose ? ratio_y : ratio_x);
    cut_down   = cut_for(transpose ? ratio_x : ratio_y);
    if (cut_by_subframe[layout]) begin
      job.subframe_en = 1'b1;
      job.subframe_left = 16'(dst_left + cut_across);
      job.subframe_top = 16'(dst_top + cut_down);
      job.subframe_right = 16'(dst_right - cut_across);
      job.subframe_bottom = 16'(dst_bottom - cut_down);
    end else begin
      job.set_clear(0, 0, 0, dst_left + cut_across, 60);
      job.set_clear(1, dst_right - cut_across, 0, 76, 60);
      job.set_clear(2, 0, 0, 76, dst_top + cut_down);
      job.set_clear(3, 0, dst_bottom - cut_down, 76, 60);
      slot.clear_mask = 8'h0F;
    end
    slot.fp16_mode = 2'($urandom_range(2, 0));
    job.out_fp16_mode = 2'd0;
    job.filter.filter_override = 1'(index % 2);
    return job;
  endfunction

  // Picks a live pixel on the given column (or row) and returns it with its neighbour one past
  // the reach, or nothing when the neighbour is outside the box
  function bit reach_pair(ref bit live[int], int line, int past, int low, int high, bit by_row,
                          output int reach_key, output int past_key);
    int keys[$];
    int key;
    if (past < low || past > high) return 1'b0;
    if (live.first(key)) begin
      do begin
        int column = key % 65536;
        int row = key / 65536;
        if ((by_row ? row : column) == line) keys.push_back(key);
      end while (live.next(
          key
      ));
    end
    if (keys.size() == 0) return 1'b0;
    reach_key = keys[$urandom_range(keys.size()-1, 0)];
    past_key = by_row ? afl_strip_fp16_untapped_test::pixel_key(reach_key % 65536, past) :
        afl_strip_fp16_untapped_test::pixel_key(past, reach_key / 65536);
    return 1'b1;
  endfunction

  // Places the specials and returns the UNPACK flags that the spec's rule gives for them
  function bit [2:0] place_specials(afl_job job, bit swap, output int unsigned columns,
                                    output int unsigned rows);
    afl_slot_cfg slot = job.slots[0];
    bit live[int];
    int key;
    int first_x = 1 << 30;
    int last_x = -1;
    int first_y = 1 << 30;
    int last_y = -1;
    int reach_key;
    int past_key;
    int placed[int];
    live_taps(job, slot, live);
    if (live.first(key)) begin
      do begin
        int column = key % 65536;
        int row = key / 65536;
        if (column < first_x) first_x = column;
        if (column > last_x) last_x = column;
        if (row < first_y) first_y = row;
        if (row > last_y) last_y = row;
      end while (live.next(
          key
      ));
    end
    columns = 0;
    rows = 0;

    // Reach columns, then reach rows
    for (int side = 0; side < 4; side++) begin
      bit by_row = side >= 2;
      int line = side % 2 == 0 ? (by_row ? first_y : first_x) : (by_row ? last_y : last_x);
      int past = side % 2 == 0 ? line - 1 : line + 1;
      int low = by_row ? afl_ref_source::first_row(slot) : afl_ref_source::first_column(slot);
      int high = by_row ? afl_ref_source::last_row(slot) : afl_ref_source::last_column(slot);
      bit [15:0] at_reach = swap ? QUIET_NAN : (by_row ? NEGATIVE_INF : POSITIVE_INF);
      bit [15:0] beyond = swap ? (by_row ? NEGATIVE_INF : POSITIVE_INF) : QUIET_NAN;
      if (!reach_pair(live, line, past, low, high, by_row, reach_key, past_key)) continue;
      if (placed.exists(reach_key) || placed.exists(past_key)) continue;
      placed[reach_key] = 1;
      placed[past_key]  = 1;
      poke_half(slot, reach_key % 65536, reach_key / 65536, $urandom_range(3, 0), at_reach);
      poke_half(slot, past_key % 65536, past_key / 65536, $urandom_range(3, 0), beyond);
      if (by_row) rows++;
      else columns++;
    end
    if (swap) return 3'b100;
    return {1'b0, rows != 0, columns != 0};
  endfunction

  virtual task run();
    fast_memory();
    for (int unsigned index = 0; index < CASES; index++) begin
      string where;
      afl_job job;
      bit swap = index >= LAYOUTS;
      bit [2:0] expected;
      int unsigned columns;
      int unsigned rows;
      int unsigned errors;
      if (!take_case(index, CASES)) continue;
      job = case_job(index, where);
      prepare(job);
      expected = place_specials(job, swap, columns, rows);
      afl_log::info(name, $sformatf(
                    "%s: %s, %0d column and %0d row ends, %s at the reach, fp16 mode %0d",
                    job.name,
                    where,
                    columns,
                    rows,
                    swap ? "NaN" : "Inf",
                    job.slots[0].fp16_mode
                    ));
      afl_log::check(columns > 0 && rows > 0, name, {
                     job.name, ": the live taps reach no column or row inside the box"});
      ring(job);
      check_report(job, END_DONE);
      env.mem.wait_idle(10000);
      sb.expect_job(job);

      // the model must agree with the placement on which values a live tap reads
      afl_log::check(sb.model.warn_unpack == expected, name, $sformatf(
                     "%s: the model sees UNPACK %03b from the placed values, the placement expects %03b",
                     job.name,
                     sb.model.warn_unpack,
                     expected
                     ));
      check_warn_fields(job);
      check_irq(IRQ_DONE);
      errors = afl_log::error_count;
      sb.check(job.name);
      if (afl_log::error_count != errors) resync(job);
    end
  endtask
endclass
