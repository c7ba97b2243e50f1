// Unit test of the whole strip path of the resampler: coefficients looked up
// by phase, the horizontal stage writing the ring that the vertical stage
// reads, checked against the specification's two passes
module tb_afl_rsmp_strip_path;
  import afl_pkg::*;
  import afl_src_pkg::*;
  import afl_rsmp_pkg::*;

  localparam int unsigned TimeoutCycles = 4_000_000;
  localparam int unsigned Rounds = 8;
  localparam int unsigned PassesPerRound = 12;
  localparam int unsigned Lanes = 2 * PPC;
  localparam int unsigned MaxColumns = STRIP_QUADS * PPC;
  localparam string DefaultTables = "doc/rsmp_coef_tables.rst.inc";

  logic clk;
  logic rst_n;

  logic segment_valid;
  logic segment_ready;
  afl_src_pixel_t [FP_PIXELS-1:0] segment;
  logic plan_valid;
  logic plan_ready;
  strip_phase_plan_t plan;
  logic item_valid;
  logic item_ready;
  afl_strip_item_t item;
  logic quad_valid;
  logic quad_ready;
  afl_src_quad_t quad;

  afl_cfg_if cfg (.clk(clk));
  afl_tbl_wr_if tbl (.clk(clk));

  afl_rsmp_strip_path u_path (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .tbl          (tbl),
      .segment_valid(segment_valid),
      .segment_ready(segment_ready),
      .segment      (segment),
      .plan_valid   (plan_valid),
      .plan_ready   (plan_ready),
      .plan         (plan),
      .item_valid   (item_valid),
      .item_ready   (item_ready),
      .item         (item),
      .quad_valid   (quad_valid),
      .quad_ready   (quad_ready),
      .quad         (quad),
      .warn         ()
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  afl_src_pixel_t [FP_PIXELS-1:0] segments[$];
  strip_phase_plan_t plans[$];
  afl_strip_item_t items[$];
  int default_5tap[3][32][5];
  int default_10tap[3][32][10];
  int scaler_table[NUM_SLOTS][64][10];
  afl_src_pixel_t [PPC-1:0] expected[$];
  string expected_what[$];
  int errors;
  int checked;
  int in_rate;
  int out_rate;
  int seen_taps[int];
  int seen_flip;
  int seen_last_quad;
  int seen_offset;

  `include "afl_rsmp_tap_model.svh"

  function automatic logic [19:0] random_word(input bit fp16);
    if (fp16) begin
      logic [15:0] half;
      half = 16'($urandom());
      if ($urandom_range(0, 40) != 0 && half[14:10] == 5'h1F) half[14] = 1'b0;
      return {4'h0, half};
    end
    return $urandom_range(0, 4) == 0 ? 20'($urandom()) : 20'($urandom_range(0, 65535));
  endfunction

  function automatic int clamp_col(input int col, input int cols);
    if (col > cols - 1) col = cols - 1;
    if (col < 0) col = 0;
    return col;
  endfunction

  function automatic int floor_div8(input int value);
    return value >= 0 ? value / 8 : -((-value + 7) / 8);
  endfunction

  `include "afl_rsmp_coef_model.svh"

  function automatic int offset_of(input int taps);
    return taps == 10 ? 4 : taps == 5 ? 2 : 0;
  endfunction

  // One 2D pass through both stages
  task automatic make_pass();
    int taps_x;
    int taps_y;
    int span_x;
    int span_y;
    int columns;
    int base;
    int lines;
    int step_x16;
    int step_y16;
    int source_cols;
    int rows;
    int band_max;
    int first_col;
    int last_col;
    int segment_count;
    int quads;
    bit flip_x;
    bit flip_y;
    bit fp16;
    bit unit;
    int tap_col[MaxColumns];
    int done_at[MaxColumns];
    int slot;
    int phase_x[MaxColumns];
    int coef_x[MaxColumns][LONG_TAPS];
    int phase_y[];
    int coef_y[][LONG_TAPS];
    int first_row[];
    int low_row[];
    logic [19:0] source[][][4];
    logic [19:0] horizontal[][MaxColumns][4];
    int write_at[$];
    int write_quads[$];
    int write_pair[$];

    slot   = $urandom_range(0, NUM_SLOTS - 1);
    taps_x = taps_of(cfg.cfg.slot[slot].sclr.length_x);
    taps_y = taps_of(cfg.cfg.slot[slot].sclr.length_y);
    span_x = taps_x - 1;
    span_y = taps_y - 1;
    seen_taps[10*taps_y+taps_x]++;
    // The pass starts at any quad of the ring row
    base = $urandom_range(0, 1) == 0 ? 0 : PPC * $urandom_range(0, STRIP_QUADS - 1);
    columns = $urandom_range(1, MaxColumns - base);
    if (base + columns == MaxColumns) seen_last_quad++;
    if (base != 0) seen_offset++;
    lines = $urandom_range(1, 10);
    step_x16 = $urandom_range(0, 1) == 0 ? 16 * $urandom_range(1, 4) : $urandom_range(4, 64);
    step_y16 = $urandom_range(0, 1) == 0 ? 16 * $urandom_range(1, 4) : $urandom_range(4, 64);
    flip_x = 1'($urandom());
    flip_y = 1'($urandom());
    if (flip_x || flip_y) seen_flip++;
    fp16 = $urandom_range(0, 3) == 0;
    unit = 1'($urandom());
    band_max = 13 - taps_y < STRIP_BAND_ROWS ? 13 - taps_y : STRIP_BAND_ROWS;
    quads = (columns + PPC - 1) / PPC;

    // Columns
    first_col = 1 << 30;
    last_col = -(1 << 30);
    for (int d = 0; d < columns; d++) begin
      int position;
      position   = flip_x ? columns - 1 - d : d;
      tap_col[d] = ((8 + position * step_x16) >> 4) - offset_of(taps_x);
      if (tap_col[d] < first_col) first_col = tap_col[d];
      if (tap_col[d] + span_x > last_col) last_col = tap_col[d] + span_x;
      phase_x[d] = $urandom_range(0, 31);
      for (int k = 0; k < LONG_TAPS; k++) coef_x[d][k] = expected_coef(slot, 1'b0, phase_x[d], k);
    end
    source_cols = last_col - $urandom_range(0, 3);
    if (source_cols < 1) source_cols = 1;

    // Rows, counted in walk order
    first_row = new[lines];
    low_row = new[lines];
    phase_y = new[lines];
    coef_y = new[lines];
    rows = 1;
    for (int line = 0; line < lines; line++) begin
      int center;
      center = (8 + line * step_y16) >> 4;
      first_row[line] = flip_y ? center - offset_of(taps_y) + span_y : center - offset_of(taps_y);
      if (center - offset_of(taps_y) + span_y + 1 > rows)
        rows = center - offset_of(taps_y) + span_y + 1;
    end
    rows = rows - $urandom_range(0, 2);
    if (rows < 1) rows = 1;
    for (int line = 0; line < lines; line++) begin
      low_row[line] = clamp_col(flip_y ? first_row[line] - span_y : first_row[line], rows);
    end
    for (int line = 0; line < lines; line++) begin
      phase_y[line] = $urandom_range(0, 31);
      for (int k = 0; k < LONG_TAPS; k++)
      coef_y[line][k] = expected_coef(slot, 1'b1, phase_y[line], k);
    end

    // Source and the horizontal pass of the specification
    source = new[rows];
    horizontal = new[rows];
    foreach (source[r]) begin
      source[r] = new[source_cols];
      for (int c = 0; c < source_cols; c++) begin
        for (int comp = 0; comp < 4; comp++) source[r][c][comp] = random_word(fp16);
      end
      for (int d = 0; d < MaxColumns; d++) begin
        int dd;
        dd = d < columns ? d : columns - 1;
        for (int comp = 0; comp < 4; comp++) begin
          logic [19:0] column[LONG_TAPS];
          for (int k = 0; k < LONG_TAPS; k++) begin
            column[k] = source[r][clamp_col(tap_col[dd]+(k<=span_x?k : 0), source_cols)][comp];
          end
          horizontal[r][d][comp] = taps_x == 1 ? column[0] : tap_sum(column, coef_x[dd], fp16);
        end
      end
    end

    // Writes of the horizontal stage
    segment_count = floor_div8(last_col - first_col) + 1;
    for (int d = 0; d < columns; d++) done_at[d] = floor_div8(tap_col[d] + span_x - first_col);
    for (int pair = base / Lanes; pair * Lanes < base + columns; pair++) begin
      int low;
      int at;
      int live;
      low  = 1 << 30;
      at   = 0;
      live = 0;
      for (int lane = 0; lane < Lanes; lane++) begin
        int d;
        d = pair * Lanes + lane - base;
        if (d < 0 || d >= columns) continue;
        live |= 1 << (lane / PPC);
        if (tap_col[d] < low) low = tap_col[d];
        if (done_at[d] > at) at = done_at[d];
      end
      if (low - first_col >= 8 * (at - 3)) begin
        write_at.push_back(at);
        write_quads.push_back(live);
        write_pair.push_back(pair);
      end else begin
        for (int half = 0; half < 2; half++) begin
          if (!live[half]) continue;
          low = 1 << 30;
          at  = 0;
          for (int lane = half * PPC; lane < (half + 1) * PPC; lane++) begin
            int d;
            d = pair * Lanes + lane - base;
            if (d < 0 || d >= columns) continue;
            if (tap_col[d] < low) low = tap_col[d];
            if (done_at[d] > at) at = done_at[d];
          end
          write_at.push_back(at);
          write_quads.push_back(1 << half);
          write_pair.push_back(pair);
        end
      end
    end

    // Segments and plans, band by band
    for (int band_first = 0; band_first < rows;) begin
      int band_rows;
      int band_writes;
      int writes_done;
      band_rows = $urandom_range(1, band_max);
      if (band_rows > rows - band_first) band_rows = rows - band_first;
      band_writes = band_rows * write_at.size();
      writes_done = 0;
      for (int s = 0; s < segment_count; s++) begin
        afl_src_pixel_t [FP_PIXELS-1:0] seg;
        bit taken;
        for (int r = 0; r < FP_ROWS; r++) begin
          for (int c = 0; c < FP_COLS; c++) begin
            int row;
            row = band_first + (r < band_rows ? r : band_rows - 1);
            for (int comp = 0; comp < 4; comp++) begin
              seg[r*FP_COLS+c][comp] = source[row][clamp_col(first_col+8*s+c, source_cols)][comp];
            end
          end
        end
        segments.push_back(seg);
        taken = 1'b0;
        for (int r = 0; r < band_rows; r++) begin
          foreach (write_at[w]) begin
            strip_phase_plan_t p;
            int window_first;
            if (write_at[w] != s) continue;
            window_first = first_col + 8 * (s - 3);
            p = '0;
            p.take = !taken;
            taken = 1'b1;
            p.write = 1'b1;
            p.band_rows = STRIP_BAND_W'(band_rows);
            p.band_row = STRIP_BAND_W'(r);
            writes_done++;
            p.band_last = writes_done == band_writes;
            p.pair = STRIP_PAIR_W'(write_pair[w]);
            p.quad_en = 2'(write_quads[w]);
            p.one = taps_x == 1;
            p.fp16 = fp16;
            p.slot = SLOT_W'(slot);
            for (int lane = 0; lane < Lanes; lane++) begin
              int d;
              d = write_pair[w] * Lanes + lane - base;
              if (d < 0) d = 0;
              if (d >= columns) d = columns - 1;
              p.offset[lane] = STRIP_WINDOW_W'(tap_col[d] - window_first);
              p.phase[lane]  = PHASE_W'(phase_x[d]);
            end
            plans.push_back(p);
          end
        end
        if (!taken) begin
          strip_phase_plan_t p;
          p = '0;
          p.take = 1'b1;
          p.slot = SLOT_W'(slot);
          plans.push_back(p);
        end
      end
      band_first += band_rows;
    end

    // Destination quads and the vertical pass of the specification
    for (int line = 0; line < lines; line++) begin
      for (int q = 0; q < quads; q++) begin
        afl_strip_item_t it;
        afl_src_pixel_t [PPC-1:0] exp;
        logic [$bits(afl_src_dest_t)-1:0] dest_bits;
        bit last_of_line;
        bit last_of_pass;
        last_of_line = q == quads - 1;
        last_of_pass = last_of_line && line == lines - 1;
        it = '0;
        it.nofetch = $urandom_range(0, 24) == 0;
        it.pass_last = last_of_pass;
        it.rows = STRIP_ROW_W'(rows);
        it.hand_back = STRIP_ROW_W'(last_of_line && !last_of_pass ? low_row[line+1] : low_row[line]);
        it.first = (STRIP_ROW_W + 1)'(first_row[line]);
        it.span = STRIP_TAP_W'(span_y);
        it.descend = flip_y;
        it.one = taps_y == 1;
        it.phase = PHASE_W'(phase_y[line]);
        it.slot = SLOT_W'(slot);
        it.quad = STRIP_QUAD_W'(base / PPC + q);
        it.fp16 = fp16;
        it.clamp_unit = unit;
        dest_bits = {$urandom(), $urandom(), $urandom(), $urandom()};
        it.dest = afl_src_dest_t'(dest_bits);
        items.push_back(it);
        exp = '0;
        if (!it.nofetch) begin
          for (int lane = 0; lane < PPC; lane++) begin
            for (int comp = 0; comp < 4; comp++) begin
              logic [19:0] column[LONG_TAPS];
              logic [19:0] value;
              for (int k = 0; k < LONG_TAPS; k++) begin
                int row;
                row = k > span_y ? first_row[line] : flip_y ? first_row[line] - k : first_row[line] + k;
                column[k] = horizontal[clamp_col(row, rows)][q*PPC+lane][comp];
              end
              value = taps_y == 1 ? column[0] : tap_sum(column, coef_y[line], fp16);
              exp[lane][comp] = output_clamp(value, fp16, unit);
            end
          end
        end
        expected.push_back(exp);
        expected_what.push_back($sformatf(
                                "taps %0dx%0d steps %0d/%0d flips %0d%0d line %0d quad %0d fp16 %0d",
                                taps_x,
                                taps_y,
                                step_x16,
                                step_y16,
                                flip_x,
                                flip_y,
                                line,
                                q,
                                fp16
                                ));
      end
    end
  endtask

  // -------------------------------------------------------------------------
  // Drivers and checker
  // -------------------------------------------------------------------------
  task automatic drive_segments();
    while (segments.size() != 0) begin
      segment_valid <= 1'b0;
      while ($urandom_range(0, 99) >= in_rate) @(posedge clk);
      segment_valid <= 1'b1;
      segment <= segments.pop_front();
      do @(posedge clk); while (!segment_ready);
    end
    segment_valid <= 1'b0;
  endtask

  task automatic drive_plans();
    while (plans.size() != 0) begin
      plan_valid <= 1'b0;
      while ($urandom_range(0, 99) >= in_rate) @(posedge clk);
      plan_valid <= 1'b1;
      plan <= plans.pop_front();
      do @(posedge clk); while (!plan_ready);
    end
    plan_valid <= 1'b0;
  endtask

  task automatic drive_items();
    while (items.size() != 0) begin
      item_valid <= 1'b0;
      while ($urandom_range(0, 99) >= in_rate) @(posedge clk);
      item_valid <= 1'b1;
      item <= items.pop_front();
      do @(posedge clk); while (!item_ready);
    end
    item_valid <= 1'b0;
  endtask

  always @(posedge clk) begin
    if (rst_n && quad_valid && quad_ready) begin
      afl_src_pixel_t [PPC-1:0] exp;
      string what;
      if (expected.size() == 0) begin
        $error("quad with none expected");
        errors++;
      end else begin
        exp  = expected.pop_front();
        what = expected_what.pop_front();
        checked++;
        if (quad.pixel != exp) begin
          errors++;
          if (errors <= 10) begin
            $display("MISMATCH quad %0d (%s): seen %h expected %h", checked, what, quad.pixel, exp);
          end
        end
      end
    end
    quad_ready <= $urandom_range(0, 99) < out_rate;
  end

  // Reset in the middle of a few passes, then go on from an empty path
  task automatic reset_mid_round();
    in_rate  = 60;
    out_rate = 60;
    for (int pass = 0; pass < 3; pass++) make_pass();
    fork
      begin
        fork
          drive_segments();
          drive_plans();
          drive_items();
        join
      end
      repeat ($urandom_range(50, 600)) @(posedge clk);
    join_any
    disable fork;
    rst_n <= 1'b0;
    segment_valid <= 1'b0;
    plan_valid <= 1'b0;
    item_valid <= 1'b0;
    repeat (3) @(posedge clk);
    segments.delete();
    plans.delete();
    items.delete();
    expected.delete();
    expected_what.delete();
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  initial begin
    errors = 0;
    checked = 0;
    out_rate = 100;
    rst_n = 1'b0;
    segment_valid = 1'b0;
    plan_valid = 1'b0;
    item_valid = 1'b0;
    segment = '0;
    plan = '0;
    item = '0;
    cfg.cfg = '0;
    cfg.job_start = 1'b0;
    cfg.job_active = 1'b0;
    cfg.stop = 1'b0;
    tbl.valid = 1'b0;
    tbl.table_id = TABLE_SCALER;
    tbl.slot = '0;
    tbl.header = 1'b0;
    tbl.index = '0;
    tbl.data = '0;
    read_defaults();
    load_tables();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int round = 0; round < Rounds; round++) begin
      cfg.cfg.filter.coef_override = 1'($urandom());
      for (int s = 0; s < NUM_SLOTS; s++) begin
        cfg.cfg.slot[s].sclr.length_x = afl_filter_len_e'($urandom_range(0, 3));
        cfg.cfg.slot[s].sclr.length_y = afl_filter_len_e'($urandom_range(0, 3));
        cfg.cfg.slot[s].step_x = random_step();
        cfg.cfg.slot[s].step_y = random_step();
      end
      in_rate  = round < 2 ? 100 : $urandom_range(20, 100);
      out_rate = round == 0 ? 100 : $urandom_range(20, 100);
      for (int pass = 0; pass < PassesPerRound; pass++) make_pass();
      fork
        drive_segments();
        drive_plans();
        drive_items();
      join
      while (expected.size() != 0) @(posedge clk);
      if (round == Rounds / 2) reset_mid_round();
    end
    $display("PERF strip_path_quads_checked %0d", checked);
    $display("PERF strip_path_tap_pairs %0d", seen_taps.num());
    $display("PERF strip_path_passes_flipped %0d", seen_flip);
    $display("PERF strip_path_passes_offset %0d", seen_offset);
    $display("PERF strip_path_passes_last_quad %0d", seen_last_quad);
    if (seen_offset == 0 || seen_last_quad == 0) begin
      $error("no pass started past quad 0 or reached the ring row's last quad");
      errors++;
    end
    if (errors != 0) $fatal(1, "FAIL %0d of %0d quads", errors, checked);
    $display("PASS");
    $finish;
  end

  initial begin
    repeat (TimeoutCycles) @(posedge clk);
    $fatal(1, "FAIL time-out, %0d quads checked, %0d expected", checked, expected.size());
  end

endmodule
