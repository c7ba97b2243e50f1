// Record expander of the strip path. A segment record carries one step of
// the horizontal plan for a whole band; we send its footprint on as the
// band's next segment and turn it into one plan per band row, one clock
// each. With SlotFlipY the band's rows are reversed first, so band rows
// always count in ring order. We keep the FP16 specials of the last four
// segments of every band row, as the horizontal stage keeps their pixels,
// so that each plan carries the specials under every lane's taps.
module afl_rsmp_expand
  import afl_pkg::*;
  import afl_src_pkg::*;
  import afl_rsmp_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
          afl_cfg_if.unit cfg,

    input  logic         rec_valid,
    output logic         rec_ready,
    input  afl_fp_comp_t rec,

    output logic                           segment_valid,
    input  logic                           segment_ready,
    output afl_src_pixel_t [FP_PIXELS-1:0] segment,

    output logic              plan_valid,
    input  logic              plan_ready,
    output strip_phase_plan_t plan
);

  typedef afl_src_pixel_t [FP_COLS-1:0] segment_row_t;
  typedef afl_fp16_warn_t [FP_COLS-1:0] special_row_t;
  typedef afl_fp16_warn_t [STRIP_WINDOW_COLS-1:0] special_window_t;

  // Incoming record
  // The record's padding and the footprint's side fields are not read
  /* verilator lint_off UNUSEDSIGNAL */
  afl_strip_rec_t rec_in;
  afl_fp_comp_t record;
  /* verilator lint_on UNUSEDSIGNAL */
  afl_strip_seg_t seg_in;
  segment_row_t [FP_ROWS-1:0] rows_in;
  segment_row_t [FP_ROWS-1:0] ordered;
  special_row_t [FP_ROWS-1:0] special_in;
  special_row_t [FP_ROWS-1:0] special_ordered;
  logic descend;

  assign record = rec;
  assign rec_in = afl_strip_rec_t'(record.rec);
  assign seg_in = rec_in.seg;
  assign rows_in = record.pixel;
  assign special_in = record.special;
  assign descend = cfg.cfg.slot[record.slot].ctrl.flip_y;

  // Band row k is footprint row band_rows - 1 - k when the walk descends
  always_comb begin
    ordered = rows_in;
    special_ordered = special_in;
    if (descend) begin
      for (int row = 0; row < FP_ROWS; row++) begin
        for (int band_rows = 1; band_rows <= FP_ROWS; band_rows++) begin
          if (seg_in.band_rows == STRIP_BAND_W'(band_rows) && row < band_rows) begin
            ordered[row] = rows_in[band_rows-1-row];
            special_ordered[row] = special_in[band_rows-1-row];
          end
        end
      end
    end
  end

  // Head record
  logic head_valid_q;
  // The segment's column count is not read here
  /* verilator lint_off UNUSEDSIGNAL */
  afl_strip_seg_t head_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SLOT_W-1:0] slot_q;
  segment_row_t [FP_ROWS-1:0] pixel_q;
  logic segment_sent_q;
  logic [STRIP_BAND_W-1:0] row_q;
  logic [STRIP_BAND_W-1:0] plans;
  logic last_plan;
  logic plans_done;
  logic segment_done;
  logic head_done;

  assign plans = head_q.write ? head_q.band_rows : STRIP_BAND_W'(head_q.take);
  assign last_plan = row_q + 1'b1 >= plans;
  assign plan_valid = head_valid_q && row_q < plans;
  assign segment_valid = head_valid_q && head_q.take && !segment_sent_q;
  assign plans_done = row_q >= plans || (plan_ready && last_plan);
  assign segment_done = !head_q.take || segment_sent_q || segment_ready;
  assign head_done = head_valid_q && plans_done && segment_done;
  assign rec_ready = !head_valid_q || head_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      segment_sent_q <= 1'b0;
      row_q <= '0;
    end else if (rec_ready) begin
      head_valid_q <= rec_valid;
      segment_sent_q <= 1'b0;
      row_q <= '0;
    end else begin
      if (segment_valid && segment_ready) begin
        segment_sent_q <= 1'b1;
      end
      if (plan_valid && plan_ready) begin
        row_q <= row_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rec_ready && rec_valid) begin
      head_q  <= seg_in;
      slot_q  <= record.slot;
      pixel_q <= ordered;
    end
  end

  assign segment = pixel_q;

  // Specials of every band row's window. The head's own segment is kept
  // apart and joins the window of its plans; it is shifted into the older
  // segments only as the head leaves, so the skid buffer's output drives
  // no window enable.
  special_row_t [FP_ROWS-1:0] special_head_q;
  special_window_t [FP_ROWS-1:0] special_q;
  special_window_t [FP_ROWS-1:0] special_window;
  logic [3:0] taps_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      special_q <= '0;
    end else if (rec_ready && head_valid_q && head_q.take) begin
      special_q <= special_window;
    end
  end

  always_ff @(posedge clk) begin
    if (rec_ready && rec_valid) begin
      special_head_q <= special_ordered;
      taps_q <= seg_in.one ? 4'd1 : filter_taps(cfg.cfg.slot[record.slot].sclr.length_x);
    end
  end

  always_comb begin
    for (int row = 0; row < FP_ROWS; row++) begin
      special_window[row] = special_q[row];
      if (head_q.take) begin
        special_window[row] = {special_head_q[row], special_q[row][STRIP_WINDOW_COLS-1:FP_COLS]};
      end
    end
  end

  // Specials under each lane's taps, columns offset to offset + taps - 1
  special_window_t special_row;
  strip_special_t  special_plan;

  always_comb begin
    special_row = special_window[0];
    for (int row = 1; row < FP_ROWS; row++) begin
      if (row_q == STRIP_BAND_W'(row)) begin
        special_row = special_window[row];
      end
    end
    for (int lane = 0; lane < STRIP_LANES; lane++) begin
      special_plan[lane] = '0;
      for (int col = 0; col < STRIP_WINDOW_COLS; col++) begin
        logic [STRIP_WINDOW_W:0] distance;
        distance = (STRIP_WINDOW_W + 1)'(col) - (STRIP_WINDOW_W + 1)'(head_q.offset[lane]);
        if (col >= int'(head_q.offset[lane]) && distance < (STRIP_WINDOW_W + 1)'(taps_q)) begin
          special_plan[lane] = special_plan[lane] | special_row[col];
        end
      end
    end
  end

  // Plan of the current band row
  always_comb begin
    plan.take = head_q.take && row_q == '0;
    plan.write = head_q.write;
    plan.band_rows = head_q.band_rows;
    plan.band_row = row_q;
    plan.band_last = head_q.band_last && head_q.write && last_plan;
    plan.pair = head_q.pair;
    plan.quad_en = head_q.quad_en;
    plan.offset = head_q.offset;
    plan.phase = head_q.phase;
    plan.slot = slot_q;
    plan.one = head_q.one;
    plan.fp16 = head_q.fp16;
    plan.special = special_plan;
  end

endmodule
