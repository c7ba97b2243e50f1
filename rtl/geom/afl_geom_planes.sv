// Per-plane footprint requests. A luma request of a YUV slot needs chroma
// around the columns and rows inside its clamp box, out to the upsampler's
// reach. We mirror the two chroma windows per plane that unpack keeps, and
// when neither covers the request we read a new window (two stacked ones when
// the taps span more than five chroma rows) ahead of the luma request. The
// luma request then carries where its window sits in the kept ones.
module afl_geom_planes
  import afl_pkg::*;
  import afl_cups_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          afl_cfg_if.unit      cfg,
          afl_stream_if.sink   req_in,
          afl_stream_if.source req_out
);

  localparam int unsigned WideW = COORD_W + 2;

  typedef logic signed [WideW-1:0] wide_t;

  // Stream ends
  logic in_valid;
  logic in_ready;
  afl_fp_req_t in_req;
  logic out_valid;
  logic out_ready;
  afl_fp_req_t out_req;

  assign in_valid = req_in.valid;
  assign in_req = req_in.data;
  assign req_in.ready = in_ready;
  assign req_out.valid = out_valid;
  assign req_out.data = out_req;
  assign out_ready = req_out.ready;

  // Request input
  logic req_valid;
  logic req_ready;
  afl_fp_req_t req;

  afl_skid #(
      .WIDTH($bits(afl_fp_req_t))
  ) u_in_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_req),
      .out_valid(req_valid),
      .out_ready(req_ready),
      .out_data (req)
  );

  function automatic wide_t clamp_wide(input wide_t value, input wide_t low, input wide_t high);
    wide_t result;
    result = value;
    if (value < low) result = low;
    if (value > high) result = high;
    return result;
  endfunction

  function automatic logic signed [CUPS_BOUND_W-1:0] bound(input wide_t value);
    return
        CUPS_BOUND_W'(clamp_wide(value, -(2 ** (CUPS_BOUND_W - 1)), 2 ** (CUPS_BOUND_W - 1) - 1));
  endfunction

  // Stage handshakes
  logic valid_1;
  logic valid_2;
  logic valid_3;
  logic ready_1;
  logic ready_2;
  logic ready_3;

  // ---------------------------------------------------------------------------
  // Stage 1: luma columns and rows inside the clamp box, chroma box
  // ---------------------------------------------------------------------------
  // Only the format, source box and upsampler fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  afl_slot_cfg_t slot_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  afl_cups_fmt_t fmt_0;
  wide_t luma_x0_0;
  wide_t luma_x1_0;
  wide_t luma_y0_0;
  wide_t luma_y1_0;
  wide_t src_right_0;
  wide_t src_bottom_0;

  assign slot_cfg = cfg.cfg.slot[req.slot];
  assign fmt_0 = cups_format(slot_cfg.fmt.pixel_format);
  assign luma_x0_0 = clamp_wide(wide_t'(req.x), wide_t'(req.clamp.x0), wide_t'(req.clamp.x1) - 1);
  assign luma_x1_0 = clamp_wide(
      wide_t'(req.x) + wide_t'(FP_COLS - 1), wide_t'(req.clamp.x0), wide_t'(req.clamp.x1) - 1
  );
  assign luma_y0_0 = clamp_wide(wide_t'(req.y), wide_t'(req.clamp.y0), wide_t'(req.clamp.y1) - 1);
  assign luma_y1_0 = clamp_wide(
      wide_t'(req.y) + wide_t'(FP_ROWS - 1), wide_t'(req.clamp.y0), wide_t'(req.clamp.y1) - 1
  );
  assign src_right_0 = wide_t'(slot_cfg.src_rect.right[31:16])
      + wide_t'(|slot_cfg.src_rect.right[15:0]) - 1;
  assign src_bottom_0 = wide_t'(slot_cfg.src_rect.bottom[31:16])
      + wide_t'(|slot_cfg.src_rect.bottom[15:0]) - 1;

  afl_fp_req_t req_1;
  logic yuv_1;
  afl_cups_fmt_t fmt_1;
  wide_t luma_x0_1;
  wide_t luma_x1_1;
  wide_t luma_y0_1;
  wide_t luma_y1_1;
  wide_t next_x0_1;
  wide_t next_x1_1;
  wide_t next_y0_1;
  wide_t next_y1_1;
  logic [2:0] col_first_1;
  logic [2:0] row_first_1;
  wide_t box_x0_1;
  wide_t box_x1_1;
  wide_t box_y0_1;
  wide_t box_y1_1;
  logic [1:0] siting_x_1;
  logic [1:0] siting_y_1;
  afl_filter_len_e length_x_1;
  afl_filter_len_e length_y_1;
  logic override_1;
  logic [19:0][15:0] coeff_1;

  always_ff @(posedge clk) begin
    if (ready_1) begin
      req_1 <= req;
      yuv_1 <= fmt_0.yuv && !req.nofetch && req.plane == '0;
      fmt_1 <= fmt_0;
      luma_x0_1 <= luma_x0_0;
      luma_x1_1 <= luma_x1_0;
      luma_y0_1 <= luma_y0_0;
      luma_y1_1 <= luma_y1_0;
      next_x0_1 <= luma_x1_0 > luma_x0_0 ? luma_x0_0 + 1 : luma_x0_0;
      next_x1_1 <= luma_x1_0 > luma_x0_0 ? luma_x1_0 - 1 : luma_x1_0;
      next_y0_1 <= luma_y1_0 > luma_y0_0 ? luma_y0_0 + 1 : luma_y0_0;
      next_y1_1 <= luma_y1_0 > luma_y0_0 ? luma_y1_0 - 1 : luma_y1_0;
      col_first_1 <= 3'(clamp_wide(luma_x0_0 - wide_t'(req.x), 0, FP_COLS - 1));
      row_first_1 <= 3'(clamp_wide(luma_y0_0 - wide_t'(req.y), 0, FP_ROWS - 1));
      box_x0_1 <= wide_t'(slot_cfg.src_rect.left[31:16]) >>> fmt_0.sub_x;
      box_x1_1 <= src_right_0 >>> fmt_0.sub_x;
      box_y0_1 <= wide_t'(slot_cfg.src_rect.top[31:16]) >>> fmt_0.sub_y;
      box_y1_1 <= src_bottom_0 >>> fmt_0.sub_y;
      siting_x_1 <= slot_cfg.fmt.chroma_loc_h;
      siting_y_1 <= slot_cfg.fmt.chroma_loc_v;
      length_x_1 <= slot_cfg.sclr.chroma_length_x;
      length_y_1 <= slot_cfg.sclr.chroma_length_y;
      override_1 <= slot_cfg.ctrl.cups_coeff_override;
      coeff_1 <= slot_cfg.cups_coeff;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: chroma columns and rows the taps need, inside the chroma box.
  // Only taps with weight count. Phases alternate between neighbouring luma
  // columns, so the lowest tap belongs to one of the first two columns and
  // the highest to one of the last two.
  // ---------------------------------------------------------------------------
  function automatic wide_t tap_low(input afl_cups_axis_t axis);
    return wide_t'(axis.first) + wide_t'(weight_low(axis.weight));
  endfunction

  function automatic wide_t tap_high(input afl_cups_axis_t axis);
    return wide_t'(axis.first) + wide_t'(weight_high(axis.weight));
  endfunction

  function automatic wide_t lower(input wide_t a, input wide_t b);
    return a < b ? a : b;
  endfunction

  function automatic wide_t upper(input wide_t a, input wide_t b);
    return a > b ? a : b;
  endfunction

  afl_cups_axis_t [3:0] col_axis_1;
  afl_cups_axis_t [3:0] row_axis_1;
  wide_t [3:0] col_pos_1;
  wide_t [3:0] row_pos_1;

  assign col_pos_1 = {luma_x1_1, next_x1_1, next_x0_1, luma_x0_1};
  assign row_pos_1 = {luma_y1_1, next_y1_1, next_y0_1, luma_y0_1};

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      col_axis_1[i] = axis_taps(afl_cups_pos_t'(col_pos_1[i]), fmt_1.sub_x, siting_x_1, length_x_1,
                                override_1, coeff_1);
      row_axis_1[i] = axis_taps(afl_cups_pos_t'(row_pos_1[i]), fmt_1.sub_y, siting_y_1, length_y_1,
                                override_1, coeff_1);
    end
  end

  afl_fp_req_t req_2;
  logic yuv_2;
  logic slack_2;
  afl_cups_fmt_t fmt_2;
  wide_t need_x0_2;
  wide_t need_x1_2;
  wide_t need_y0_2;
  wide_t need_y1_2;
  wide_t base_x_2;
  wide_t base_y_2;
  logic [2:0] col_first_2;
  logic [2:0] col_last_2;
  logic [2:0] row_first_2;
  logic [2:0] row_last_2;
  wide_t box_x0_2;
  wide_t box_x1_2;
  wide_t box_y0_2;
  wide_t box_y1_2;

  always_ff @(posedge clk) begin
    if (ready_2) begin
      req_2 <= req_1;
      yuv_2 <= yuv_1;
      fmt_2 <= fmt_1;
      need_x0_2 <= clamp_wide(
          lower(tap_low(col_axis_1[0]), tap_low(col_axis_1[1])), box_x0_1, box_x1_1
      );
      need_x1_2 <= clamp_wide(
          upper(tap_high(col_axis_1[2]), tap_high(col_axis_1[3])), box_x0_1, box_x1_1
      );
      need_y0_2 <= clamp_wide(
          lower(tap_low(row_axis_1[0]), tap_low(row_axis_1[1])), box_y0_1, box_y1_1
      );
      need_y1_2 <= clamp_wide(
          upper(tap_high(row_axis_1[2]), tap_high(row_axis_1[3])), box_y0_1, box_y1_1
      );
      slack_2 <= fmt_1.sub_y && length_y_1 == FILTER_5TAP;
      // Column 0 and row 0 as if the box did not cut the window
      base_x_2 <= luma_x0_1 - wide_t'(col_first_1);
      base_y_2 <= luma_y0_1 - wide_t'(row_first_1);
      col_first_2 <= col_first_1;
      col_last_2 <= col_first_1 + 3'(luma_x1_1 - luma_x0_1);
      row_first_2 <= row_first_1;
      row_last_2 <= row_first_1 + 3'(luma_y1_1 - luma_y0_1);
      box_x0_2 <= box_x0_1;
      box_x1_2 <= box_x1_1;
      box_y0_2 <= box_y0_1;
      box_y1_2 <= box_y1_1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: kept windows, hit or refill
  // ---------------------------------------------------------------------------
  logic [CUPS_ENTRIES-1:0] entry_valid_q;
  logic [CUPS_ENTRIES-1:0][SLOT_W-1:0] entry_slot_q;
  wide_t [CUPS_ENTRIES-1:0] entry_x_q;
  wide_t [CUPS_ENTRIES-1:0] entry_y_q;
  logic last_used_q;

  wide_t width_2;
  wide_t align_2;
  logic tall_2;
  logic [CUPS_ENTRIES-1:0] hit_2;
  logic [CUPS_ENTRIES-1:0] pair_hit_2;
  logic victim_2;
  logic top_2;
  logic bottom_2;
  logic [1:0] windows_2;
  wide_t new_x_2;
  wide_t new_y_2;
  wide_t top_x_2;
  wide_t top_y_2;

  assign width_2 = wide_t'(window_cols(fmt_2));
  assign align_2 = fmt_2.narrow ? wide_t'(-2) : wide_t'(-4);
  assign tall_2 = need_y1_2 - need_y0_2 >= wide_t'(CUPS_WIN_ROWS);
  assign victim_2 = !last_used_q;
  assign new_x_2 = need_x0_2 & align_2;
  // A 5-tap window starts a row higher when it can, because the next luma row
  // of the other phase reaches one chroma row further up
  assign new_y_2 = slack_2 && need_y1_2 - need_y0_2 < wide_t'(CUPS_WIN_ROWS - 1)
      && need_y0_2 > box_y0_2 ? need_y0_2 - 1 : need_y0_2;

  always_comb begin
    for (int e = 0; e < CUPS_ENTRIES; e++) begin
      logic cols;
      cols = entry_valid_q[e] && entry_slot_q[e] == req_2.slot && need_x0_2 >= entry_x_q[e]
          && need_x1_2 < entry_x_q[e] + width_2 && need_y0_2 >= entry_y_q[e];
      hit_2[e] = cols && need_y1_2 < entry_y_q[e] + wide_t'(CUPS_WIN_ROWS);
      pair_hit_2[e] = cols && need_y1_2 < entry_y_q[e] + wide_t'(CUPS_VROWS)
          && entry_valid_q[1-e] && entry_slot_q[1-e] == req_2.slot
          && entry_x_q[1-e] == entry_x_q[e]
          && entry_y_q[1-e] == entry_y_q[e] + wide_t'(CUPS_WIN_ROWS);
    end

    windows_2 = '0;
    if (!tall_2) begin
      if (hit_2[0]) begin
        top_2 = 1'b0;
      end else if (hit_2[1]) begin
        top_2 = 1'b1;
      end else begin
        top_2 = victim_2;
        windows_2 = 2'd1;
      end
      bottom_2 = top_2;
    end else begin
      if (pair_hit_2[0]) begin
        top_2 = 1'b0;
      end else if (pair_hit_2[1]) begin
        top_2 = 1'b1;
      end else begin
        top_2 = victim_2;
        windows_2 = 2'd2;
      end
      bottom_2 = !top_2;
    end
    if (!yuv_2) begin
      windows_2 = '0;
    end

    top_x_2 = windows_2 != '0 ? new_x_2 : entry_x_q[top_2];
    top_y_2 = windows_2 != '0 ? new_y_2 : entry_y_q[top_2];
  end

  // Entry state follows the decisions, so the next request sees them
  always_ff @(posedge clk) begin
    if (!rst_n || cfg.job_start) begin
      entry_valid_q <= '0;
      last_used_q   <= 1'b0;
    end else if (valid_2 && ready_3 && yuv_2) begin
      last_used_q <= top_2;
      if (windows_2 != '0) begin
        entry_valid_q[top_2] <= 1'b1;
        entry_valid_q[bottom_2] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_2 && ready_3 && yuv_2 && windows_2 != '0) begin
      entry_slot_q[top_2] <= req_2.slot;
      entry_x_q[top_2] <= new_x_2;
      entry_y_q[top_2] <= new_y_2;
      if (windows_2 == 2'd2) begin
        entry_slot_q[bottom_2] <= req_2.slot;
        entry_x_q[bottom_2] <= new_x_2;
        entry_y_q[bottom_2] <= new_y_2 + wide_t'(CUPS_WIN_ROWS);
      end
    end
  end

  // Requests of this luma request: windows per plane, then luma
  afl_fp_req_t luma_3;
  logic [1:0] windows_3;
  logic planar_3;
  logic top_3;
  logic narrow_3;
  wide_t window_x_3;
  wide_t window_y_3;
  afl_box_t window_box_3;
  wide_t box_x0_3;
  wide_t box_x1_3;
  wide_t box_y0_3;
  wide_t box_y1_3;

  always_ff @(posedge clk) begin
    if (ready_3) begin
      luma_3 <= req_2;
      luma_3.cups <= '0;
      if (yuv_2) begin
        luma_3.cups.top <= top_2;
        luma_3.cups.bottom <= bottom_2;
        luma_3.cups.luma_x <= CUPS_LX_W'(base_x_2 - (top_x_2 <<< fmt_2.sub_x));
        luma_3.cups.luma_y <= CUPS_LY_W'(base_y_2 - (top_y_2 <<< fmt_2.sub_y));
        luma_3.cups.col_first <= col_first_2;
        luma_3.cups.col_last <= col_last_2;
        luma_3.cups.row_first <= row_first_2;
        luma_3.cups.row_last <= row_last_2;
      end
      windows_3 <= windows_2;
      planar_3 <= fmt_2.planar;
      top_3 <= top_2;
      narrow_3 <= fmt_2.narrow;
      window_x_3 <= new_x_2;
      window_y_3 <= new_y_2;
      // Window reads use columns of four samples, or of two 4-byte pairs
      window_box_3.x0 <= COORD_W'(box_x0_2 >>> (fmt_2.narrow ? 1 : 2));
      window_box_3.x1 <= COORD_W'((box_x1_2 >>> (fmt_2.narrow ? 1 : 2)) + wide_t'(1));
      window_box_3.y0 <= COORD_W'(box_y0_2);
      window_box_3.y1 <= COORD_W'(box_y1_2 + 1);
      box_x0_3 <= box_x0_2;
      box_x1_3 <= box_x1_2;
      box_y0_3 <= box_y0_2;
      box_y1_3 <= box_y1_2;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: issue, one request per clock
  // ---------------------------------------------------------------------------
  logic [2:0] step_q;
  logic [2:0] steps_3;
  logic last_step;
  logic stacked;
  logic [PLANE_W-1:0] plane;
  wide_t issue_y;
  afl_cups_win_t window;
  afl_fp_req_t issue;
  logic issue_ready;

  // Window order: top window of each plane, then the bottom ones
  assign steps_3 = 3'(windows_3) * (planar_3 ? 3'd2 : 3'd1);
  assign last_step = step_q == steps_3;
  assign stacked = planar_3 ? step_q[1] : step_q[0];
  assign plane = planar_3 ? PLANE_W'(step_q[0]) + 1'b1 : PLANE_W'(1);
  assign issue_y = window_y_3 + (stacked ? wide_t'(CUPS_WIN_ROWS) : '0);

  always_comb begin
    window.entry = stacked ? !top_3 : top_3;
    window.col_low = bound(box_x0_3 - window_x_3);
    window.col_high = bound(box_x1_3 - window_x_3);
    window.row_low = bound(box_y0_3 - issue_y);
    window.row_high = bound(box_y1_3 - issue_y);

    issue = luma_3;
    if (!last_step) begin
      issue.cups = '0;
      issue.nofetch = 1'b0;
      issue.plane = plane;
      issue.x = (COORD_W + 1)'(window_x_3 >>> (narrow_3 ? 1 : 2));
      issue.y = (COORD_W + 1)'(issue_y);
      issue.clamp = window_box_3;
      issue.rec = FP_REC_W'(window);
    end
  end

  assign ready_3   = !valid_3 || (issue_ready && last_step);
  assign ready_2   = !valid_2 || ready_3;
  assign ready_1   = !valid_1 || ready_2;
  assign req_ready = ready_1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_1 <= 1'b0;
      valid_2 <= 1'b0;
      valid_3 <= 1'b0;
      step_q  <= '0;
    end else begin
      if (ready_1) valid_1 <= req_valid;
      if (ready_2) valid_2 <= valid_1;
      if (ready_3) valid_3 <= valid_2;
      if (valid_3 && issue_ready) begin
        step_q <= last_step ? '0 : step_q + 1'b1;
      end
    end
  end

  // Request output
  afl_skid #(
      .WIDTH($bits(afl_fp_req_t))
  ) u_out_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_3),
      .in_ready (issue_ready),
      .in_data  (issue),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_req)
  );

endmodule
