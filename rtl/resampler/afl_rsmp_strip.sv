// Strip buffer and vertical stage. Bands of horizontally filtered source rows
// take the next free rows of a ring of twelve, and destination quads wait on
// their own stream until every row their taps reach is in. A quad reads one
// quad address of up to ten rows in one clock, filters it down the column and
// hands back the rows that no later quad of its pass reads. The ring also
// keeps the FP16 specials under each horizontal result's taps, and a quad
// raises those of its tapped rows in its covered, unfilled lanes.
module afl_rsmp_strip
  import afl_pkg::*;
  import afl_src_pkg::*;
  import afl_rsmp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic           beat_valid,
    output logic           beat_ready,
    input  strip_beat_t    beat,
    input  strip_special_t beat_special,

    input  logic        item_valid,
    output logic        item_ready,
    input  strip_item_t item,

    output logic          quad_valid,
    input  logic          quad_ready,
    output afl_src_quad_t quad,

    output afl_fp16_warn_t warn
);

  localparam int unsigned Comps = 4;
  localparam int unsigned VertStages = 10;
  localparam int unsigned Stages = 2 + VertStages;
  localparam int unsigned PixelW = PPC * $bits(afl_src_pixel_t);
  localparam int unsigned SpecialW = PPC * $bits(afl_fp16_warn_t);
  localparam int unsigned WordW = SpecialW + PixelW;

  // Ring accounts, seen by the writer and the reader
  strip_count_t written_q;
  strip_count_t pass_base_q;
  strip_row_t   released_q;
  strip_count_t freed;
  strip_count_t held;
  strip_slot_t  write_slot_q;
  strip_slot_t  pass_slot_q;

  assign freed = pass_base_q + STRIP_COUNT_W'(released_q);
  assign held  = written_q - freed;

  // Row beats
  logic beat_s_valid;
  logic beat_s_ready;
  strip_beat_t beat_s;
  strip_special_t beat_special_s;
  logic beat_fire;
  logic band_done;
  strip_slot_t beat_slot;
  logic [STRIP_SLOT_W:0] beat_slot_sum;

  afl_skid #(
      .WIDTH($bits(strip_special_t) + $bits(strip_beat_t))
  ) u_beat_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_valid),
      .in_ready (beat_ready),
      .in_data  ({beat_special, beat}),
      .out_valid(beat_s_valid),
      .out_ready(beat_s_ready),
      .out_data ({beat_special_s, beat_s})
  );

  // A band takes its rows only when all of them are free
  assign beat_s_ready = held + STRIP_COUNT_W'(beat_s.band_rows) <= STRIP_COUNT_W'(STRIP_ROWS);
  assign beat_fire = beat_s_valid && beat_s_ready;
  assign band_done = beat_fire && beat_s.band_last;
  assign beat_slot_sum = (STRIP_SLOT_W + 1)'(write_slot_q) + (STRIP_SLOT_W + 1)'(beat_s.band_row);
  assign beat_slot = beat_slot_sum >= (STRIP_SLOT_W + 1)'(STRIP_ROWS)
      ? STRIP_SLOT_W'(beat_slot_sum - (STRIP_SLOT_W + 1)'(STRIP_ROWS)) : STRIP_SLOT_W'(beat_slot_sum);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_q <= '0;
      write_slot_q <= '0;
    end else if (band_done) begin
      logic [STRIP_SLOT_W:0] next_slot;
      next_slot = (STRIP_SLOT_W + 1)'(write_slot_q) + (STRIP_SLOT_W + 1)'(beat_s.band_rows);
      written_q <= written_q + STRIP_COUNT_W'(beat_s.band_rows);
      write_slot_q <= next_slot >= (STRIP_SLOT_W + 1)'(STRIP_ROWS)
          ? STRIP_SLOT_W'(next_slot - (STRIP_SLOT_W + 1)'(STRIP_ROWS)) : STRIP_SLOT_W'(next_slot);
    end
  end

  // Destination quads
  logic item_s_valid;
  logic item_s_ready;
  strip_item_t item_s;
  strip_row_t [LONG_TAPS-1:0] tap_row_s;

  afl_skid #(
      .WIDTH($bits(strip_item_t))
  ) u_item_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (item_valid),
      .in_ready (item_ready),
      .in_data  (item),
      .out_valid(item_s_valid),
      .out_ready(item_s_ready),
      .out_data (item_s)
  );

  // Tap rows, clamped to the pass. Taps past the filter's span have zero
  // coefficients and read the row of tap 0.
  always_comb begin
    for (int k = 0; k < LONG_TAPS; k++) begin
      logic signed [STRIP_ROW_W+1:0] row;
      row = (STRIP_ROW_W + 2)'(item_s.first);
      if (k <= int'(item_s.span)) begin
        row = item_s.descend ? row - (STRIP_ROW_W + 2)'(k) : row + (STRIP_ROW_W + 2)'(k);
      end
      if (row >= $signed((STRIP_ROW_W + 2)'(item_s.rows))) begin
        row = $signed((STRIP_ROW_W + 2)'(item_s.rows)) - (STRIP_ROW_W + 2)'(1);
      end
      tap_row_s[k] = row < 0 ? '0 : STRIP_ROW_W'(row);
    end
  end

  // Rows that must be in before the quad leaves: its taps and the rows it
  // hands back, and for the last quad of a pass the whole pass
  logic [STRIP_ROW_W:0] need_s;

  always_comb begin
    logic [STRIP_ROW_W:0] top;
    top = (STRIP_ROW_W + 1)'(tap_row_s[0]) + 1'b1;
    for (int k = 1; k < LONG_TAPS; k++) begin
      if (!item_s.descend && item_s.span == STRIP_TAP_W'(k)) begin
        top = (STRIP_ROW_W + 1)'(tap_row_s[k]) + 1'b1;
      end
    end
    need_s = item_s.nofetch ? '0 : top;
    if ((STRIP_ROW_W + 1)'(item_s.hand_back) > need_s) begin
      need_s = (STRIP_ROW_W + 1)'(item_s.hand_back);
    end
    if (item_s.pass_last) begin
      need_s = (STRIP_ROW_W + 1)'(item_s.rows);
    end
  end

  // Head: the quad waits here for its rows
  logic head_valid_q;
  strip_item_t head_q;
  strip_row_t [LONG_TAPS-1:0] tap_row_q;
  logic [STRIP_ROW_W:0] need_q;
  logic enable;
  logic rows_in;
  logic issue;
  strip_count_t available;

  assign available = written_q - pass_base_q;
  assign rows_in = STRIP_COUNT_W'(need_q) <= available;
  assign issue = head_valid_q && rows_in && enable;
  assign item_s_ready = !head_valid_q || issue;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else if (item_s_ready) begin
      head_valid_q <= item_s_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (item_s_ready && item_s_valid) begin
      head_q <= item_s;
      tap_row_q <= tap_row_s;
      need_q <= need_s;
    end
  end

  // Hand back rows once the quad has read them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_base_q <= '0;
      released_q  <= '0;
      pass_slot_q <= '0;
    end else if (issue) begin
      if (head_q.pass_last) begin
        pass_base_q <= pass_base_q + STRIP_COUNT_W'(head_q.rows);
        released_q <= '0;
        pass_slot_q <= strip_slot_of(
            (STRIP_ROW_W + 1)'(pass_slot_q) + (STRIP_ROW_W + 1)'(head_q.rows)
        );
      end else if (head_q.hand_back > released_q) begin
        released_q <= head_q.hand_back;
      end
    end
  end

  // Ring RAMs, one per row and quad parity
  logic read_odd;
  logic [STRIP_PAIR_W-1:0] read_pair;
  logic [STRIP_ROWS-1:0][1:0][WordW-1:0] ram_word;

  assign read_odd  = head_q.quad[0];
  assign read_pair = head_q.quad[STRIP_QUAD_W-1:1];

  for (genvar row = 0; row < STRIP_ROWS; row++) begin : g_row
    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      afl_ram_1r1w #(
          .WIDTH(WordW),
          .DEPTH(STRIP_PAIRS)
      ) u_ram (
          .clk    (clk),
          .wr_en  (beat_fire && beat_s.quad_en[bank] && beat_slot == STRIP_SLOT_W'(row)),
          .wr_addr(beat_s.pair),
          .wr_data({beat_special_s[bank*PPC+:PPC], beat_s.pixel[bank*PPC+:PPC]}),
          .rd_en  (issue && !head_q.nofetch && read_odd == 1'(bank)),
          .rd_addr(read_pair),
          .rd_data(ram_word[row][bank])
      );
    end
  end

  // Stage 1: ring slot of every tap
  strip_slot_t [LONG_TAPS-1:0] tap_slot_1;
  logic odd_1;
  strip_item_t item_1;
  logic [Stages-1:0] valid_q;

  always_ff @(posedge clk) begin
    if (enable) begin
      for (int k = 0; k < LONG_TAPS; k++) begin
        tap_slot_1[k] <=
            strip_slot_of((STRIP_ROW_W + 1)'(pass_slot_q) + (STRIP_ROW_W + 1)'(tap_row_q[k]));
      end
      odd_1  <= read_odd;
      item_1 <= head_q;
    end
  end

  // Stage 2: taps gathered from their rows, and the specials of the rows
  // that the taps up to the span read
  afl_src_pixel_t [LONG_TAPS-1:0][PPC-1:0] tap_2;
  afl_fp16_warn_t [PPC-1:0] special_2;
  // Only the filter controls and the record are read from here on
  /* verilator lint_off UNUSEDSIGNAL */
  strip_item_t item_2;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (enable) begin
      afl_fp16_warn_t [PPC-1:0] special;
      special = '0;
      for (int k = 0; k < LONG_TAPS; k++) begin
        logic [WordW-1:0] word;
        word = ram_word[0][odd_1];
        for (int row = 1; row < STRIP_ROWS; row++) begin
          if (tap_slot_1[k] == STRIP_SLOT_W'(row)) begin
            word = ram_word[row][odd_1];
          end
        end
        tap_2[k] <= word[PixelW-1:0];
        if (k <= int'(item_1.span)) begin
          special = special | word[WordW-1:PixelW];
        end
      end
      special_2 <= special;
      item_2 <= item_1;
    end
  end

  // Stages 3 to 12: column filters
  afl_src_pixel_t [PPC-1:0] filtered;

  for (genvar lane = 0; lane < PPC; lane++) begin : g_lane
    for (genvar comp = 0; comp < Comps; comp++) begin : g_comp
      afl_comp_t [LONG_TAPS-1:0] column;

      always_comb begin
        for (int k = 0; k < LONG_TAPS; k++) begin
          column[k] = tap_2[k][lane][comp];
        end
      end

      afl_rsmp_taps u_column (
          .clk       (clk),
          .enable    (enable),
          .tap       (column),
          .coef      (item_2.coef),
          .fp16      (item_2.fp16),
          .one       (item_2.one),
          .clamp_en  (1'b1),
          .clamp_unit(item_2.clamp_unit),
          .result    (filtered[lane][comp])
      );
    end
  end

  // Warnings of the covered, unfilled lanes, once per quad
  logic [PPC-1:0] live_2;
  afl_fp16_warn_t warn_2;

  always_comb begin
    live_2 = item_2.dest.lanes & ~item_2.dest.fill;
    warn_2 = '0;
    for (int lane = 0; lane < PPC; lane++) begin
      if (live_2[lane]) begin
        warn_2 = warn_2 | special_2[lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      warn <= '0;
    end else begin
      warn <= enable && valid_q[1] && !item_2.nofetch ? warn_2 : '0;
    end
  end

  // Record beside the filters
  afl_src_dest_t dest_f;
  logic nofetch_f;

  afl_delay #(
      .WIDTH($bits(afl_src_dest_t) + 1),
      .DEPTH(VertStages)
  ) u_record (
      .clk     (clk),
      .enable  (enable),
      .in_data ({item_2.dest, item_2.nofetch}),
      .out_data({dest_f, nofetch_f})
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (enable) begin
      valid_q <= {valid_q[Stages-2:0], issue};
    end
  end

  // Quad output
  logic out_valid;
  logic out_ready;
  afl_src_quad_t out_quad;

  assign out_valid = valid_q[Stages-1];
  assign out_quad.pixel = nofetch_f ? '0 : filtered;
  assign out_quad.quad = dest_unpack(dest_f);
  assign enable = !out_valid || out_ready;

  afl_skid #(
      .WIDTH($bits(afl_src_quad_t))
  ) u_out_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_valid),
      .in_ready (out_ready),
      .in_data  (out_quad),
      .out_valid(quad_valid),
      .out_ready(quad_ready),
      .out_data (quad)
  );

endmodule
