// Footprint request to line lookups.
// Three stages turn an 8x5 window request into the window of memory it
// really reads: columns and rows are clamped to the request's box, then the
// window's word columns and rows give up to ten lines (tag and set) and, for
// each of the up to fifteen words, the line slot and word index it comes from.
module afl_cache_addr
  import afl_pkg::*;
  import afl_cache_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
           afl_cfg_if.unit cfg,
    input  logic           in_valid,
    output logic           in_ready,
    input  afl_fp_req_t    in_req,
    output logic           out_valid,
    input  logic           out_ready,
    output lookup_t        out_lookup
);

  typedef logic signed [COORD_W+1:0] wide_coord_t;

  // Stage registers
  logic valid_a;
  logic valid_b;
  logic valid_c;
  logic ready_a;
  logic ready_b;
  logic ready_c;

  // Stage A: clamped window
  afl_coord_t left_a;
  afl_coord_t right_a;
  afl_coord_t top_a;
  afl_coord_t bottom_a;
  logic [FP_COLS-1:0][2:0] col_low_a;
  logic [FP_ROWS-1:0][2:0] row_low_a;
  bpp_log_t bpp_a;
  afl_line_shape_e shape_a;
  logic [SURF_ID_W-1:0] surface_a;
  fp_meta_t meta_a;

  // Stage B: window words
  logic [WORD_COL_W-1:0] word_left_b;
  logic [WORD_COL_W-1:0] word_right_b;
  afl_coord_t top_b;
  afl_coord_t bottom_b;
  logic [4:0] byte_left_b;
  logic [FP_COLS-1:0][2:0] col_b;
  logic [FP_ROWS-1:0][2:0] row_b;
  bpp_log_t bpp_b;
  afl_line_shape_e shape_b;
  logic [SURF_ID_W-1:0] surface_b;
  fp_meta_t meta_b;

  // Handshakes
  assign ready_c   = !valid_c || out_ready;
  assign ready_b   = !valid_b || ready_c;
  assign ready_a   = !valid_a || ready_b;
  assign in_ready  = ready_a;
  assign out_valid = valid_c;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_a <= 1'b0;
      valid_b <= 1'b0;
      valid_c <= 1'b0;
    end else begin
      if (ready_a) valid_a <= in_valid;
      if (ready_b) valid_b <= valid_a;
      if (ready_c) valid_c <= valid_b;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage A
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  afl_slot_cfg_t slot_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  wide_coord_t   box_left;
  wide_coord_t   box_right;
  wide_coord_t   box_top;
  wide_coord_t   box_bottom;

  assign slot_cfg = cfg.cfg.slot[in_req.slot];
  assign box_left = wide_coord_t'(in_req.clamp.x0);
  assign box_right = wide_coord_t'(in_req.clamp.x1) - 1'b1;
  assign box_top = wide_coord_t'(in_req.clamp.y0);
  assign box_bottom = wide_coord_t'(in_req.clamp.y1) - 1'b1;

  function automatic afl_coord_t clamp_coord(input wide_coord_t value, input wide_coord_t low,
                                             input wide_coord_t high);
    if (value < low) return afl_coord_t'(low);
    if (value > high) return afl_coord_t'(high);
    return afl_coord_t'(value);
  endfunction

  always_ff @(posedge clk) begin
    if (ready_a) begin
      for (int c = 0; c < FP_COLS; c++) begin
        col_low_a[c] <=
            3'(clamp_coord(wide_coord_t'(in_req.x) + wide_coord_t'(c), box_left, box_right));
      end
      for (int r = 0; r < FP_ROWS; r++) begin
        row_low_a[r] <=
            3'(clamp_coord(wide_coord_t'(in_req.y) + wide_coord_t'(r), box_top, box_bottom));
      end
      left_a <= clamp_coord(wide_coord_t'(in_req.x), box_left, box_right);
      right_a <= clamp_coord(
          wide_coord_t'(in_req.x) + wide_coord_t'(FP_COLS - 1), box_left, box_right
      );
      top_a <= clamp_coord(wide_coord_t'(in_req.y), box_top, box_bottom);
      bottom_a <= clamp_coord(
          wide_coord_t'(in_req.y) + wide_coord_t'(FP_ROWS - 1), box_top, box_bottom
      );
      bpp_a <= bytes_per_pixel_log2(slot_cfg.fmt.pixel_format, in_req.plane);
      shape_a <= slot_cfg.fmt.line_shape;
      for (int p = 0; p < PLANES; p++) begin
        if (in_req.plane == PLANE_W'(p)) surface_a <= cfg.surface_id[in_req.slot][p];
      end
      meta_a.cups <= in_req.cups;
      meta_a.nofetch <= in_req.nofetch;
      meta_a.slot <= in_req.slot;
      meta_a.plane <= in_req.plane;
      meta_a.rec <= in_req.rec;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage B
  // ---------------------------------------------------------------------------
  logic [WORD_COL_W+4:0] byte_left;
  // Only the word column of the right edge is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WORD_COL_W+4:0] byte_right;
  /* verilator lint_on UNUSEDSIGNAL */

  assign byte_left = (WORD_COL_W + 5)'(left_a) << bpp_a;
  assign byte_right = ((WORD_COL_W + 5)'(right_a) << bpp_a) | ((WORD_COL_W + 5)'(1) << bpp_a) - 1'b1;

  always_ff @(posedge clk) begin
    if (ready_b) begin
      word_left_b <= byte_left[WORD_COL_W+4:5];
      word_right_b <= byte_right[WORD_COL_W+4:5];
      byte_left_b <= byte_left[4:0];
      top_b <= top_a;
      bottom_b <= bottom_a;
      for (int c = 0; c < FP_COLS; c++) col_b[c] <= col_low_a[c] - left_a[2:0];
      for (int r = 0; r < FP_ROWS; r++) row_b[r] <= row_low_a[r] - top_a[2:0];
      bpp_b <= bpp_a;
      shape_b <= shape_a;
      surface_b <= surface_a;
      meta_b <= meta_a;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage C
  // ---------------------------------------------------------------------------
  logic [1:0] word_shift;
  logic [1:0] row_shift;
  logic [LINE_COL_W-1:0] line_left;
  logic [LINE_COL_W-1:0] line_right;
  logic [LINE_ROW_W-1:0] line_top;
  logic [LINE_ROW_W-1:0] line_bottom;
  logic [1:0] line_cols;
  logic [2:0] line_rows;
  logic [1:0] word_cols;
  logic [2:0] pixel_rows;
  logic [2:0] word_phase;
  logic [2:0] row_phase;
  lookup_t lookup;

  assign word_shift = words_log2(shape_b);
  assign row_shift = rows_log2(shape_b);
  assign line_left = LINE_COL_W'(word_left_b >> word_shift);
  assign line_right = LINE_COL_W'(word_right_b >> word_shift);
  assign line_top = LINE_ROW_W'(top_b >> row_shift);
  assign line_bottom = LINE_ROW_W'(bottom_b >> row_shift);
  assign line_cols = 2'(line_right - line_left);
  assign line_rows = 3'(line_bottom - line_top);
  assign word_cols = 2'(word_right_b - word_left_b);
  assign pixel_rows = 3'(bottom_b - top_b);
  assign word_phase = 3'(word_left_b) & ((3'd1 << word_shift) - 1'b1);
  assign row_phase = 3'(top_b) & ((3'd1 << row_shift) - 1'b1);

  always_comb begin
    lookup = '0;

    // Lines
    for (int dr = 0; dr < FP_ROWS; dr++) begin
      for (int dc = 0; dc < FP_WORD_COLS; dc++) begin
        logic [LINE_SLOT_W-1:0] slot;
        logic [ LINE_COL_W-1:0] col;
        logic [ LINE_ROW_W-1:0] row;
        slot = line_slot_index(2'(dc), 3'(dr));
        col  = line_left + LINE_COL_W'(dc);
        row  = line_top + LINE_ROW_W'(dr);
        if (2'(dc) <= line_cols && 3'(dr) <= line_rows && (dc < 2 || dr < 2)) begin
          lookup.line[slot].valid = !meta_b.nofetch;
          lookup.line[slot].set = line_set(shape_b, col, row);
          lookup.line[slot].tag.surface = surface_b;
          lookup.line[slot].tag.col = col;
          lookup.line[slot].tag.row = row;
        end
      end
    end

    // Words, d = column + 3 x row of the window
    for (int d = 0; d < FP_WORDS; d++) begin
      logic [3:0] column_in_line;
      logic [3:0] row_in_line;
      column_in_line = 4'(word_phase) + 4'(d % FP_WORD_COLS);
      row_in_line = 4'(row_phase) + 4'(d / FP_WORD_COLS);
      lookup.word[d].valid = !meta_b.nofetch && 2'(d % FP_WORD_COLS) <= word_cols
          && 3'(d / FP_WORD_COLS) <= pixel_rows;
      lookup.word[d].line =
          line_slot_index(2'(column_in_line >> word_shift), 3'(row_in_line >> row_shift));
      lookup.word[d].index = LINE_WORD_W'((row_in_line & ((4'd1 << row_shift) - 1'b1)) << word_shift)
          | LINE_WORD_W'(column_in_line & ((4'd1 << word_shift) - 1'b1));
    end

    // Steering
    lookup.steer.bank0 = BANK_W'(word_left_b) + BANK_W'(top_b) + BANK_W'(top_b) + BANK_W'(top_b);
    lookup.steer.bpp   = bpp_b;
    for (int c = 0; c < FP_COLS; c++) begin
      lookup.steer.col_offset[c] = COL_OFFSET_W'(byte_left_b) + (COL_OFFSET_W'(col_b[c]) << bpp_b);
    end
    lookup.steer.row = row_b;
    lookup.shape = shape_b;
    lookup.meta = meta_b;
  end

  always_ff @(posedge clk) begin
    if (ready_c) begin
      out_lookup <= lookup;
    end
  end

endmodule
