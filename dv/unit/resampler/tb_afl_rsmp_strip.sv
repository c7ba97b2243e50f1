// Unit test of the strip buffer ring and the vertical stage
module tb_afl_rsmp_strip;
  import afl_pkg::*;
  import afl_src_pkg::*;
  import afl_rsmp_pkg::*;

  localparam int unsigned TimeoutCycles = 3_000_000;
  localparam int unsigned Rounds = 20;
  localparam int unsigned PassesPerRound = 24;

  logic clk;
  logic rst_n;

  logic beat_valid;
  logic beat_ready;
  strip_beat_t beat;
  logic item_valid;
  logic item_ready;
  strip_item_t item;
  logic quad_valid;
  logic quad_ready;
  afl_src_quad_t quad;

  afl_rsmp_strip u_strip (
      .clk         (clk),
      .rst_n       (rst_n),
      .beat_valid  (beat_valid),
      .beat_ready  (beat_ready),
      .beat        (beat),
      .beat_special('0),
      .item_valid  (item_valid),
      .item_ready  (item_ready),
      .item        (item),
      .quad_valid  (quad_valid),
      .quad_ready  (quad_ready),
      .quad        (quad),
      .warn        ()
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  typedef struct {
    afl_src_pixel_t [PPC-1:0] pixel;
    afl_src_dest_t            dest;
  } expected_t;

  strip_beat_t beats[$];
  strip_item_t items[$];
  expected_t expected[$];
  string expected_what[$];
  int errors;
  int checked;
  int beat_rate;
  int item_rate;
  int out_rate;
  int seen_taps[int];
  int seen_descend;
  int seen_band[int];
  int seen_upscale;
  int seen_downscale;
  int seen_background;
  int seen_last_quad;

  `include "afl_rsmp_tap_model.svh"

  // -------------------------------------------------------------------------
  // Stimulus: one pass of horizontally filtered rows and its destination quads
  // -------------------------------------------------------------------------
  function automatic logic [19:0] random_word(input bit fp16);
    if (fp16) begin
      logic [15:0] half;
      half = 16'($urandom());
      if ($urandom_range(0, 40) != 0 && half[14:10] == 5'h1F) half[14] = 1'b0;
      return {4'h0, half};
    end
    case ($urandom_range(
        0, 9
    ))
      0: return 20'($urandom());
      1: return 20'(-$urandom_range(0, 98303));
      default: return 20'($urandom_range(0, 163837));
    endcase
  endfunction

  function automatic int clamp_row(input int row, input int rows);
    if (row > rows - 1) row = rows - 1;
    if (row < 0) row = 0;
    return row;
  endfunction

  task automatic make_pass(input bit last_of_round);
    int taps;
    int span;
    int offset;
    int band_max;
    int lines;
    int step16;
    int start16;
    int rows;
    int first_quad;
    int last_quad;
    bit descend;
    bit fp16;
    bit unit;
    bit background;
    int coef[LONG_TAPS];
    int low_row[];
    int first_row[];
    afl_src_pixel_t data[][STRIP_QUADS][PPC];

    case ($urandom_range(
        0, 3
    ))
      0: taps = 1;
      1: taps = 2;
      2: taps = 5;
      default: taps = 10;
    endcase
    span = taps - 1;
    offset = taps == 10 ? 4 : taps == 5 ? 2 : 0;
    band_max = 13 - taps < STRIP_BAND_ROWS ? 13 - taps : STRIP_BAND_ROWS;
    lines = $urandom_range(1, 14);
    step16 = $urandom_range(0, 2) == 0 ? 16 * $urandom_range(1, 4) : $urandom_range(4, 64);
    start16 = $urandom_range(0, 40);
    descend = 1'($urandom());
    fp16 = $urandom_range(0, 3) == 0;
    unit = 1'($urandom());
    background = $urandom_range(0, 15) == 0;
    first_quad = $urandom_range(0, STRIP_QUADS - 1);
    last_quad = $urandom_range(first_quad, STRIP_QUADS - 1);
    seen_taps[taps]++;
    if (descend) seen_descend++;
    if (step16 < 16) seen_upscale++;
    if (step16 > 16) seen_downscale++;
    if (background) seen_background++;
    if (last_quad == STRIP_QUADS - 1) seen_last_quad++;

    // Rows and tap rows of each destination line
    low_row = new[lines];
    first_row = new[lines];
    rows = 1;
    for (int line = 0; line < lines; line++) begin
      int center;
      center = (start16 + line * step16) >> 4;
      first_row[line] = descend ? center - offset + span : center - offset;
      if (center - offset + span + 1 > rows) rows = center - offset + span + 1;
    end
    rows = rows - $urandom_range(0, 3);
    if (rows < 1) rows = 1;
    for (int line = 0; line < lines; line++) begin
      low_row[line] = clamp_row(descend ? first_row[line] - span : first_row[line], rows);
    end
    if (background) rows = 0;

    for (int k = 0; k < LONG_TAPS; k++) begin
      coef[k] = k < taps ?
          $urandom_range(0, 1) == 0 ? $urandom_range(0, 1023) - 512 : $urandom_range(0, 96) : 0;
    end

    // Rows in bands, two quads a beat
    data = new[rows];
    for (int row = 0; row < rows; row++) begin
      for (int q = first_quad; q <= last_quad; q++) begin
        for (int lane = 0; lane < PPC; lane++) begin
          for (int comp = 0; comp < 4; comp++) data[row][q][lane][comp] = random_word(fp16);
        end
      end
    end
    for (int band_first = 0; band_first < rows;) begin
      int band_rows;
      band_rows = $urandom_range(1, band_max);
      if (band_rows > rows - band_first) band_rows = rows - band_first;
      seen_band[band_rows]++;
      for (int pair = first_quad / 2; pair <= last_quad / 2; pair++) begin
        for (int r = 0; r < band_rows; r++) begin
          strip_beat_t b;
          b = '0;
          b.band_rows = STRIP_BAND_W'(band_rows);
          b.band_row = STRIP_BAND_W'(r);
          b.band_last = pair == last_quad / 2 && r == band_rows - 1;
          b.pair = STRIP_PAIR_W'(pair);
          for (int half = 0; half < 2; half++) begin
            int q;
            q = 2 * pair + half;
            if (q >= first_quad && q <= last_quad) begin
              b.quad_en[half] = 1'b1;
              for (int lane = 0; lane < PPC; lane++) begin
                b.pixel[half*PPC+lane] = data[band_first+r][q][lane];
              end
            end else begin
              b.pixel[half*PPC+:PPC] = '1;
            end
          end
          beats.push_back(b);
        end
      end
      band_first += band_rows;
    end

    // Destination quads, line by line
    for (int line = 0; line < lines; line++) begin
      for (int q = first_quad; q <= last_quad; q++) begin
        strip_item_t it;
        expected_t exp;
        logic [$bits(afl_src_dest_t)-1:0] dest_bits;
        bit last_of_line;
        bit last_of_pass;
        last_of_line = q == last_quad;
        last_of_pass = last_of_line && line == lines - 1;
        it = '0;
        it.nofetch = background || $urandom_range(0, 19) == 0;
        it.pass_last = last_of_pass;
        it.rows = STRIP_ROW_W'(rows);
        if (!background) begin
          it.hand_back = STRIP_ROW_W'(last_of_line && !last_of_pass ? low_row[line+1]
              : low_row[line]);
        end
        it.first = (STRIP_ROW_W + 1)'(first_row[line]);
        it.span = STRIP_TAP_W'(span);
        it.descend = descend;
        it.one = taps == 1;
        for (int k = 0; k < LONG_TAPS; k++) it.coef[k] = coef_t'(coef[k]);
        it.quad = STRIP_QUAD_W'(q);
        it.fp16 = fp16;
        it.clamp_unit = unit;
        dest_bits = {$urandom(), $urandom(), $urandom(), $urandom()};
        it.dest = afl_src_dest_t'(dest_bits);
        it.dest.pass_end = last_of_pass;
        it.dest.tile_last = last_of_pass && last_of_round;
        items.push_back(it);

        exp.dest = it.dest;
        expected_what.push_back($sformatf(
                                "taps %0d first %0d rows %0d descend %0d line %0d quad %0d fp16 %0d",
                                taps,
                                first_row[line],
                                rows,
                                descend,
                                line,
                                q,
                                fp16
                                ));
        exp.pixel = '0;
        if (!it.nofetch) begin
          for (int lane = 0; lane < PPC; lane++) begin
            for (int comp = 0; comp < 4; comp++) begin
              logic [19:0] column[LONG_TAPS];
              logic [19:0] value;
              for (int k = 0; k < LONG_TAPS; k++) begin
                int row;
                row = k > span ? first_row[line] : descend ? first_row[line] - k
                    : first_row[line] + k;
                column[k] = data[clamp_row(row, rows)][q][lane][comp];
              end
              value = taps == 1 ? column[0] : tap_sum(column, coef, fp16);
              exp.pixel[lane][comp] = output_clamp(value, fp16, unit);
            end
          end
        end
        expected.push_back(exp);
      end
    end
  endtask

  // -------------------------------------------------------------------------
  // Drivers and checker
  // -------------------------------------------------------------------------
  task automatic drive_beats();
    while (beats.size() != 0) begin
      beat_valid <= 1'b0;
      while ($urandom_range(0, 99) >= beat_rate) @(posedge clk);
      beat_valid <= 1'b1;
      beat <= beats.pop_front();
      do @(posedge clk); while (!beat_ready);
    end
    beat_valid <= 1'b0;
  endtask

  task automatic drive_items();
    while (items.size() != 0) begin
      item_valid <= 1'b0;
      while ($urandom_range(0, 99) >= item_rate) @(posedge clk);
      item_valid <= 1'b1;
      item <= items.pop_front();
      do @(posedge clk); while (!item_ready);
    end
    item_valid <= 1'b0;
  endtask

  always @(posedge clk) begin
    if (rst_n && quad_valid && quad_ready) begin
      expected_t exp;
      string what;
      if (expected.size() == 0) begin
        $error("quad with none expected");
        errors++;
      end else begin
        exp  = expected.pop_front();
        what = expected_what.pop_front();
        checked++;
        if (quad.pixel != exp.pixel || quad.quad.pass_end != exp.dest.pass_end
            || quad.quad.slot != exp.dest.slot || quad.quad.lanes != exp.dest.lanes
            || quad.quad.x != {exp.dest.quad_x, exp.dest.x_low} || quad.quad.column != exp.dest.column) begin
          errors++;
          if (errors <= 10) begin
            $display("MISMATCH quad %0d (%s): seen %h expected %h", checked, what, quad.pixel,
                     exp.pixel);
          end
        end
      end
    end
    quad_ready <= $urandom_range(0, 99) < out_rate;
  end

  task automatic run_round(input int round);
    beat_rate = round < 2 ? 100 : $urandom_range(20, 100);
    item_rate = round < 2 ? 100 : $urandom_range(20, 100);
    out_rate  = round == 0 ? 100 : $urandom_range(20, 100);
    for (int pass = 0; pass < PassesPerRound; pass++) make_pass(pass == PassesPerRound - 1);
    fork
      drive_beats();
      drive_items();
    join
    while (expected.size() != 0) @(posedge clk);
  endtask

  // Reset in the middle of a round, then a round from an empty ring
  task automatic reset_mid_round();
    beat_rate = 60;
    item_rate = 60;
    out_rate  = 60;
    for (int pass = 0; pass < 4; pass++) make_pass(1'b0);
    fork
      begin
        fork
          drive_beats();
          drive_items();
        join
      end
      repeat ($urandom_range(50, 400)) @(posedge clk);
    join_any
    disable fork;
    rst_n <= 1'b0;
    beat_valid <= 1'b0;
    item_valid <= 1'b0;
    repeat (3) @(posedge clk);
    beats.delete();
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
    beat_valid = 1'b0;
    item_valid = 1'b0;
    beat = '0;
    item = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int round = 0; round < Rounds; round++) begin
      run_round(round);
      if (round == Rounds / 2) reset_mid_round();
    end
    $display("PERF strip_quads_checked %0d", checked);
    foreach (seen_taps[taps]) $display("PERF strip_passes_%0dtap %0d", taps, seen_taps[taps]);
    $display("PERF strip_passes_descending %0d", seen_descend);
    $display("PERF strip_passes_upscale %0d", seen_upscale);
    $display("PERF strip_passes_downscale %0d", seen_downscale);
    $display("PERF strip_passes_background %0d", seen_background);
    $display("PERF strip_passes_last_quad %0d", seen_last_quad);
    if (seen_last_quad == 0) begin
      $error("no pass reached the ring row's last quad");
      errors++;
    end
    for (int b = 1; b <= STRIP_BAND_ROWS; b++) begin
      if (seen_band[b] == 0) begin
        $error("no band of %0d rows", b);
        errors++;
      end
    end
    if (errors != 0) $fatal(1, "FAIL %0d of %0d quads", errors, checked);
    $display("PASS");
    $finish;
  end

  initial begin
    repeat (TimeoutCycles) @(posedge clk);
    $display("written %0d pass base %0d released %0d head valid %0d need %0d beats left %0d",
             u_strip.written_q, u_strip.pass_base_q, u_strip.released_q, u_strip.head_valid_q,
             u_strip.need_q, beats.size());
    $display("beat valid %0d rows %0d", u_strip.beat_s_valid, u_strip.beat_s.band_rows);
    $display("head rows %0d first %0d span %0d descend %0d last %0d hand back %0d nofetch %0d",
             u_strip.head_q.rows, u_strip.head_q.first, u_strip.head_q.span, u_strip.head_q.descend,
             u_strip.head_q.pass_last, u_strip.head_q.hand_back, u_strip.head_q.nofetch);
    $fatal(1, "FAIL time-out, %0d quads checked, %0d expected", checked, expected.size());
  end

endmodule
