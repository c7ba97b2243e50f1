// Footprint stages of the geometry engine. For each walked quad they cut the
// lane mask to the pass box and the slot's clear rectangles, work out each
// lane's source position, phases and first tap, flag lanes outside the source
// rectangle for fill, and place one 8x5 footprint window over the taps. The
// request carries the resampler's plan and the quad record in afl_src_rec_t.
module afl_geom_fp
  import afl_pkg::*;
  import afl_src_pkg::*;
  import afl_geom_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
          afl_cfg_if.unit cfg,

    input  logic           item_valid,
    output logic           item_ready,
    input  afl_geom_item_t item,

    input afl_pos_t [PPC-1:0] warp_pos_x,
    input afl_pos_t [PPC-1:0] warp_pos_y,

    output logic        req_valid,
    input  logic        req_ready,
    output afl_fp_req_t req
);

  localparam int unsigned Stages = 4;
  localparam int unsigned ClearRects = 8;
  localparam int unsigned TapW = POS_INT_W;
  localparam int unsigned WindowW = COORD_W + 1;

  typedef logic signed [TapW-1:0] tap_t;

  logic [Stages-1:0] valid_q;
  logic enable;

  assign enable = !valid_q[Stages-1] || req_ready;
  assign item_ready = enable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (enable) begin
      valid_q <= {valid_q[Stages-2:0], item_valid};
    end
  end

  // Taps left of the position for each filter length
  function automatic tap_t tap_back(input afl_filter_len_e length);
    case (length)
      FILTER_5TAP: return tap_t'(2);
      FILTER_10TAP: return tap_t'(4);
      default: return '0;
    endcase
  endfunction

  function automatic tap_t tap_span(input afl_filter_len_e length);
    case (length)
      FILTER_2TAP: return tap_t'(1);
      FILTER_5TAP: return tap_t'(4);
      FILTER_10TAP: return tap_t'(9);
      default: return '0;
    endcase
  endfunction

  // Clamp a tap to the source box, as a box coordinate
  function automatic afl_coord_t clamp_tap(input tap_t value, input afl_coord_t low,
                                           input afl_coord_t high);
    if (value < tap_t'(low)) begin
      return low;
    end else if (value > tap_t'(high)) begin
      return high;
    end
    return COORD_W'(value);
  endfunction

  // Stage 1: lane mask, lane positions, slot fields
  afl_geo_mode_e geo_mode_0;
  logic [7:0] clear_mask_0;
  logic [PPC-1:0] in_pass_0;
  logic [PPC-1:0] cleared_0;
  logic warp_0;

  assign geo_mode_0 = cfg.cfg.slot[item.quad.pass.slot].ctrl.geo_mode;
  assign clear_mask_0 = cfg.cfg.slot[item.quad.pass.slot].clear_rect_mask;
  assign warp_0 = geo_mode_0 inside {GEO_IPT, GEO_MESH};

  always_comb begin
    cleared_0 = '0;
    for (int lane = 0; lane < PPC; lane++) begin
      afl_coord_t x;
      x = {item.quad.x[COORD_W-1:PPC_W], PPC_W'(lane)};
      in_pass_0[lane] = x >= item.quad.pass.pass_box.x0 && x < item.quad.pass.pass_box.x1;
      for (int rect = 0; rect < ClearRects; rect++) begin
        afl_rect16_t clear;
        clear = cfg.cfg.clear_rect[rect];
        if (clear_mask_0[rect] && x >= clear.left && x < clear.right
            && item.quad.y >= clear.top && item.quad.y < clear.bottom) begin
          cleared_0[lane] = 1'b1;
        end
      end
    end
  end

  afl_geom_quad_t item_1;
  logic [PPC-1:0] lanes_1;
  afl_pos_t [PPC-1:0] pos_x_1;
  afl_pos_t [PPC-1:0] pos_y_1;
  afl_rect_u14p16_t src_1;
  logic src_mask_fill_1;
  logic transpose_1;
  afl_filter_len_e length_x_1;
  afl_filter_len_e length_y_1;

  always_ff @(posedge clk) begin
    if (enable) begin
      item_1  <= item.quad;
      lanes_1 <= item.quad.pass.background ? '0 : in_pass_0 & ~cleared_0;
      for (int lane = 0; lane < PPC; lane++) begin
        pos_x_1[lane] <= warp_0 ? warp_pos_x[lane] : item.pos_x + item.lane_dx[lane];
        pos_y_1[lane] <= warp_0 ? warp_pos_y[lane] : item.pos_y + item.lane_dy[lane];
      end
      src_1 <= cfg.cfg.slot[item.quad.pass.slot].src_rect;
      src_mask_fill_1 <= cfg.cfg.slot[item.quad.pass.slot].ctrl.src_mask_fill;
      transpose_1 <= cfg.cfg.slot[item.quad.pass.slot].ctrl.transpose;
      length_x_1 <= cfg.cfg.slot[item.quad.pass.slot].sclr.length_x;
      length_y_1 <= cfg.cfg.slot[item.quad.pass.slot].sclr.length_y;
    end
  end

  // Stage 2: first taps, phases, fill and clamp box
  afl_geom_quad_t item_2;
  logic [PPC-1:0] lanes_2;
  logic [PPC-1:0] fill_2;
  tap_t [PPC-1:0] tap_x_2;
  tap_t [PPC-1:0] tap_y_2;
  logic [PPC-1:0][PHASE_W-1:0] phase_x_2;
  logic [PPC-1:0][PHASE_W-1:0] phase_y_2;
  logic transpose_2;
  afl_box_t clamp_2;
  afl_filter_len_e length_x_2;
  afl_filter_len_e length_y_2;

  always_ff @(posedge clk) begin
    if (enable) begin
      item_2 <= item_1;
      lanes_2 <= lanes_1;
      transpose_2 <= transpose_1;
      length_x_2 <= length_x_1;
      length_y_2 <= length_y_1;
      for (int lane = 0; lane < PPC; lane++) begin
        tap_t int_x;
        tap_t int_y;
        int_x = tap_t'(pos_x_1[lane] >>> POS_FRAC_W);
        int_y = tap_t'(pos_y_1[lane] >>> POS_FRAC_W);
        // A 1-tap filter rounds to the nearer column at phase 16
        if (length_x_1 == FILTER_1TAP) begin
          tap_x_2[lane] <= int_x + tap_t'(pos_x_1[lane][POS_FRAC_W-1]);
        end else begin
          tap_x_2[lane] <= int_x - tap_back(length_x_1);
        end
        if (length_y_1 == FILTER_1TAP) begin
          tap_y_2[lane] <= int_y + tap_t'(pos_y_1[lane][POS_FRAC_W-1]);
        end else begin
          tap_y_2[lane] <= int_y - tap_back(length_y_1);
        end
        phase_x_2[lane] <= pos_x_1[lane][POS_FRAC_W-1-:PHASE_W];
        phase_y_2[lane] <= pos_y_1[lane][POS_FRAC_W-1-:PHASE_W];
        fill_2[lane] <= src_mask_fill_1 && (pos_x_1[lane] < afl_pos_t'(src_1.left)
            || pos_x_1[lane] >= afl_pos_t'(src_1.right)
            || pos_y_1[lane] < afl_pos_t'(src_1.top)
            || pos_y_1[lane] >= afl_pos_t'(src_1.bottom));
      end
      clamp_2.x0 <= src_1.left[31:POS_FRAC_W];
      clamp_2.y0 <= src_1.top[31:POS_FRAC_W];
      clamp_2.x1 <= src_1.right[31:POS_FRAC_W] + COORD_W'(|src_1.right[POS_FRAC_W-1:0]);
      clamp_2.y1 <= src_1.bottom[31:POS_FRAC_W] + COORD_W'(|src_1.bottom[POS_FRAC_W-1:0]);
    end
  end

  // Stage 3: window corner
  tap_t window_x_2;
  tap_t window_y_2;
  tap_t last_x_2;
  tap_t last_y_2;

  always_comb begin
    window_x_2 = tap_x_2[0];
    window_y_2 = tap_y_2[0];
    last_x_2   = tap_x_2[0];
    last_y_2   = tap_y_2[0];
    for (int lane = 1; lane < PPC; lane++) begin
      if (tap_x_2[lane] < window_x_2) begin
        window_x_2 = tap_x_2[lane];
      end
      if (tap_y_2[lane] < window_y_2) begin
        window_y_2 = tap_y_2[lane];
      end
      if (tap_x_2[lane] > last_x_2) begin
        last_x_2 = tap_x_2[lane];
      end
      if (tap_y_2[lane] > last_y_2) begin
        last_y_2 = tap_y_2[lane];
      end
    end
  end

  afl_geom_quad_t item_3;
  logic [PPC-1:0] lanes_3;
  logic [PPC-1:0] fill_3;
  logic nofetch_3;
  tap_t [PPC-1:0] tap_x_3;
  tap_t [PPC-1:0] tap_y_3;
  tap_t window_x_3;
  tap_t window_y_3;
  logic [PPC-1:0][PHASE_W-1:0] phase_x_3;
  logic [PPC-1:0][PHASE_W-1:0] phase_y_3;
  logic transpose_3;
  afl_box_t clamp_3;
  tap_t span_x_3;
  tap_t span_y_3;

  always_ff @(posedge clk) begin
    if (enable) begin
      item_3 <= item_2;
      lanes_3 <= lanes_2;
      fill_3 <= fill_2 & lanes_2;
      nofetch_3 <= item_2.pass.background || (lanes_2 & ~fill_2) == '0;
      tap_x_3 <= tap_x_2;
      tap_y_3 <= tap_y_2;
      window_x_3 <= window_x_2;
      window_y_3 <= window_y_2;
      phase_x_3 <= phase_x_2;
      phase_y_3 <= phase_y_2;
      transpose_3 <= transpose_2;
      clamp_3 <= clamp_2;
      span_x_3 <= last_x_2 + tap_span(length_x_2);
      span_y_3 <= last_y_2 + tap_span(length_y_2);
    end
  end

  // The fetch box is the source box cut down to the columns and rows the taps
  // use, so a quad never makes the cache fetch lines it does not need (a 1:1
  // quad touches one row, not the window's five).
  afl_box_t fetch_3;

  always_comb begin
    fetch_3.x0 = clamp_tap(window_x_3, clamp_3.x0, clamp_3.x1 - 1'b1);
    fetch_3.y0 = clamp_tap(window_y_3, clamp_3.y0, clamp_3.y1 - 1'b1);
    fetch_3.x1 = clamp_tap(span_x_3, clamp_3.x0, clamp_3.x1 - 1'b1) + 1'b1;
    fetch_3.y1 = clamp_tap(span_y_3, clamp_3.y0, clamp_3.y1 - 1'b1) + 1'b1;
  end

  // Stage 4: request and record
  function automatic logic signed [WindowW-1:0] saturate(input tap_t value);
    if (value > tap_t'(2 ** (WindowW - 1) - 1)) begin
      return {1'b0, {(WindowW - 1) {1'b1}}};
    end else if (value < -tap_t'(2 ** (WindowW - 1))) begin
      return {1'b1, {(WindowW - 1) {1'b0}}};
    end
    return WindowW'(value);
  endfunction

  afl_quad_t quad_3;
  afl_src_rec_t rec_3;

  always_comb begin
    quad_3.x = item_3.x;
    quad_3.y = item_3.y;
    quad_3.lanes = lanes_3;
    quad_3.fill = fill_3;
    quad_3.slot = item_3.pass.slot;
    quad_3.pass_end = item_3.pass_end;
    quad_3.tile_first = item_3.pass.first;
    quad_3.tile_last = item_3.pass.last;
    quad_3.job_last = item_3.pass.job_last;
    quad_3.background = item_3.pass.background;
    quad_3.tile_x = item_3.pass.tile_x;
    quad_3.tile_y = item_3.pass.tile_y;
    quad_3.tile_box = item_3.pass.tile_box;

    rec_3 = '0;
    rec_3.dest = dest_pack(quad_3);
    rec_3.plan.warp = 1'b0;
    rec_3.plan.part_lanes = lanes_3 & ~fill_3;
    rec_3.plan.part_last = 1'b1;
    rec_3.plan.transpose = transpose_3;
    rec_3.plan.phase_x = phase_x_3;
    rec_3.plan.phase_y = phase_y_3;
    for (int lane = 0; lane < PPC; lane++) begin
      rec_3.plan.col[lane] = FP_COL_W'(tap_x_3[lane] - window_x_3);
      rec_3.plan.row[lane] = FP_ROW_W'(tap_y_3[lane] - window_y_3);
    end
    // Vertical taps come from the footprint rows for now, so the strip buffer stays in bypass
    rec_3.plan.strip_write = 1'b0;
    rec_3.plan.strip_row   = '0;
    rec_3.plan.strip_read  = 1'b0;
    rec_3.plan.strip_first = '0;
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      req.nofetch <= nofetch_3;
      req.slot <= item_3.pass.slot;
      req.plane <= '0;
      req.x <= saturate(window_x_3);
      req.y <= saturate(window_y_3);
      req.clamp <= fetch_3;
      req.rec <= rec_3;
    end
  end

  assign req_valid = valid_q[Stages-1];

endmodule
