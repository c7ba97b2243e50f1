// Exhaustive check of the cache's line placement and footprint sets
module tb_afl_cache_map;
  import afl_pkg::*;
  import afl_cache_pkg::*;

  int errors;
  int footprints;

  // Placement of every line of one way, and agreement with the surface rule
  task automatic check_placement(input afl_line_shape_e shape);
    bit used[CACHE_BANKS][8];
    int words = 1 << words_log2(shape);
    int rows = 1 << rows_log2(shape);
    foreach (used[b, a]) used[b][a] = 1'b0;
    for (int s = 0; s < CACHE_SETS; s++) begin
      for (int index = 0; index < 8; index++) begin
        int bank = int'(word_bank(shape, SET_W'(s), LINE_WORD_W'(index)));
        int slot = int'(word_slot(shape, SET_W'(s), LINE_WORD_W'(index)));
        if (used[bank][slot]) begin
          errors++;
          $error("shape %0d: set %0d word %0d collides in bank %0d slot %0d", shape, s, index,
                 bank, slot);
        end
        used[bank][slot] = 1'b1;
      end
    end
    for (int col = 0; col < 40; col++) begin
      for (int row = 0; row < 40; row++) begin
        logic [SET_W-1:0] set = line_set(shape, LINE_COL_W'(col), LINE_ROW_W'(row));
        for (int j = 0; j < rows; j++) begin
          for (int i = 0; i < words; i++) begin
            int surface_bank = (col * words + i + 3 * (row * rows + j)) % CACHE_BANKS;
            int line_bank = int'(word_bank(shape, set, LINE_WORD_W'(j * words + i)));
            if (surface_bank != line_bank) begin
              errors++;
              $error("shape %0d: line (%0d, %0d) word (%0d, %0d) in bank %0d, surface says %0d",
                     shape, col, row, i, j, line_bank, surface_bank);
            end
          end
        end
      end
    end
  endtask

  // Every 8x5 window over one period of the set function
  task automatic check_footprints(input afl_line_shape_e shape, input int bpp_log);
    int words = 1 << words_log2(shape);
    int rows = 1 << rows_log2(shape);
    int bpp = 1 << bpp_log;
    int x_period = CACHE_SETS * words * WORD_BYTES / bpp;
    int y_period = CACHE_SETS * rows;
    for (int y = 0; y < y_period + FP_ROWS; y++) begin
      for (int x = 0; x < x_period + FP_COLS; x++) begin
        int word_left = x * bpp / WORD_BYTES;
        int word_right = ((x + FP_COLS) * bpp - 1) / WORD_BYTES;
        bit set_used[CACHE_SETS];
        bit bank_used[CACHE_BANKS];
        int lines = 0;
        foreach (set_used[s]) set_used[s] = 1'b0;
        foreach (bank_used[b]) bank_used[b] = 1'b0;
        footprints++;
        for (int lr = y / rows; lr <= (y + FP_ROWS - 1) / rows; lr++) begin
          for (int lc = word_left / words; lc <= word_right / words; lc++) begin
            int set = int'(line_set(shape, LINE_COL_W'(lc), LINE_ROW_W'(lr)));
            lines++;
            if (set_used[set]) begin
              errors++;
              $error("shape %0d bpp %0d window (%0d, %0d): two lines in set %0d", shape, bpp, x, y,
                     set);
            end
            set_used[set] = 1'b1;
          end
        end
        if (lines > FP_LINES) begin
          errors++;
          $error("shape %0d bpp %0d window (%0d, %0d): %0d lines", shape, bpp, x, y, lines);
        end
        for (int row = y; row < y + FP_ROWS; row++) begin
          for (int wc = word_left; wc <= word_right; wc++) begin
            int bank = (wc + 3 * row) % CACHE_BANKS;
            if (bank_used[bank]) begin
              errors++;
              $error("shape %0d bpp %0d window (%0d, %0d): two words in bank %0d", shape, bpp, x,
                     y, bank);
            end
            bank_used[bank] = 1'b1;
          end
        end
      end
    end
  endtask

  initial begin
    errors = 0;
    footprints = 0;
    for (int shape = 0; shape < SHAPES; shape++) begin
      check_placement(afl_line_shape_e'(shape));
      for (int bpp_log = 0; bpp_log < 4; bpp_log++) begin
        check_footprints(afl_line_shape_e'(shape), bpp_log);
      end
    end
    if (errors != 0) begin
      $fatal(1, "tb_afl_cache_map: %0d errors", errors);
    end
    $display("cache map: %0d windows checked", footprints);
    $display("PASS");
    $finish;
  end

endmodule
