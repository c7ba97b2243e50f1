// Footprint stages of the geometry engine. For each quad, row or column quad,
// they cut the lane mask to the pass box and the slot's clear rectangles, turn
// each lane's position into its first tap and phases, and flag lanes for
// fill. First taps are clamped to within a block of the source box, which
// changes no sample because the cache clamps every tap to the box, and lets
// far-out lanes share a footprint.
module afl_geom_fp
  import afl_pkg::*;
  import afl_src_pkg::*;
  import afl_geom_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
          afl_cfg_if.unit cfg,

    input  logic            lanes_valid,
    output logic            lanes_ready,
    input  afl_geom_lanes_t lanes,

    output logic           taps_valid,
    input  logic           taps_ready,
    output afl_geom_taps_t taps
);

  localparam int unsigned Stages = 3;
  localparam int unsigned ClearRects = 8;
  localparam afl_pos_t WarpBias = afl_pos_t'(32'h0400) - afl_pos_t'(32'h1_0000);
  localparam afl_pos_t HalfPixel = afl_pos_t'(32'h8000);

  logic [Stages-1:0] valid_q;
  logic enable;

  assign enable = !valid_q[Stages-1] || taps_ready;
  assign lanes_ready = enable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (enable) begin
      valid_q <= {valid_q[Stages-2:0], lanes_valid};
    end
  end

  // Taps left of the position for each filter length
  function automatic afl_tap_t tap_back(input afl_filter_len_e length);
    case (length)
      FILTER_5TAP: return afl_tap_t'(2);
      FILTER_10TAP: return afl_tap_t'(4);
      default: return '0;
    endcase
  endfunction

  function automatic logic [3:0] block(input afl_filter_len_e length);
    case (length)
      FILTER_2TAP: return 4'd2;
      FILTER_5TAP: return 4'd5;
      FILTER_10TAP: return 4'd10;
      default: return 4'd1;
    endcase
  endfunction

  function automatic afl_tap_t clamp_block(input afl_tap_t value, input afl_coord_t low,
                                           input afl_coord_t high, input logic [3:0] count);
    afl_tap_t first;
    first = afl_tap_t'(low) - afl_tap_t'(count) + afl_tap_t'(1);
    if (value < first) begin
      return first;
    end else if (value > afl_tap_t'(high)) begin
      return afl_tap_t'(high);
    end
    return value;
  endfunction

  // Stage 1: lane mask, lane positions, slot fields
  afl_geo_mode_e geo_mode_0;
  logic polyphase_bypass_0;
  logic [7:0] clear_mask_0;
  logic [PPC-1:0] in_pass_0;
  logic [PPC-1:0] cleared_0;
  afl_rect_u14p16_t src_0;

  assign src_0 = cfg.cfg.slot[lanes.quad.pass.slot].src_rect;
  assign geo_mode_0 = cfg.cfg.slot[lanes.quad.pass.slot].ctrl.geo_mode;
  assign polyphase_bypass_0 = cfg.cfg.slot[lanes.quad.pass.slot].ctrl.filter_bypass &&
      cfg.cfg.slot[lanes.quad.pass.slot].ctrl.filter_mode == FILTER_POLYPHASE;
  assign clear_mask_0 = cfg.cfg.slot[lanes.quad.pass.slot].clear_rect_mask;

  always_comb begin
    cleared_0 = '0;
    for (int lane = 0; lane < PPC; lane++) begin
      afl_coord_t x;
      afl_coord_t y;
      if (lanes.quad.strip.column) begin
        x = lanes.quad.x;
        y = lanes.quad.y + COORD_W'(lane);
      end else begin
        x = {lanes.quad.x[COORD_W-1:PPC_W], PPC_W'(lane)};
        y = lanes.quad.y;
      end
      in_pass_0[lane] = x >= lanes.quad.pass.pass_box.x0 && x < lanes.quad.pass.pass_box.x1
          && y >= lanes.quad.pass.pass_box.y0 && y < lanes.quad.pass.pass_box.y1;
      for (int rect = 0; rect < ClearRects; rect++) begin
        afl_rect16_t clear;
        clear = cfg.cfg.clear_rect[rect];
        if (clear_mask_0[rect] && x >= clear.left && x < clear.right
            && y >= clear.top && y < clear.bottom) begin
          cleared_0[lane] = 1'b1;
        end
      end
    end
  end

  afl_geom_quad_t item_1;
  logic [PPC-1:0] lanes_1;
  logic [PPC-1:0] invalid_1;
  afl_pos_t [PPC-1:0] pos_x_1;
  afl_pos_t [PPC-1:0] pos_y_1;
  afl_rect_u14p16_t src_1;
  afl_pos_t fill_left_1;
  afl_pos_t fill_right_1;
  afl_pos_t fill_top_1;
  afl_pos_t fill_bottom_1;
  logic src_mask_fill_1;
  logic warp_1;
  logic transpose_1;
  afl_filter_len_e length_x_1;
  afl_filter_len_e length_y_1;

  always_ff @(posedge clk) begin
    if (enable) begin
      item_1 <= lanes.quad;
      lanes_1 <= lanes.quad.pass.background ? '0 : in_pass_0 & ~cleared_0;
      invalid_1 <= lanes.invalid;
      pos_x_1 <= lanes.pos_x;
      pos_y_1 <= lanes.pos_y;
      src_1 <= src_0;
      // A lane is inside when pos + 1/2 lies in the rectangle, because pos puts
      // column centres on integers. The half comes off the bounds here so the
      // compare's stage has no add.
      fill_left_1 <= afl_pos_t'(src_0.left) - HalfPixel;
      fill_right_1 <= afl_pos_t'(src_0.right) - HalfPixel;
      fill_top_1 <= afl_pos_t'(src_0.top) - HalfPixel;
      fill_bottom_1 <= afl_pos_t'(src_0.bottom) - HalfPixel;
      src_mask_fill_1 <= cfg.cfg.slot[lanes.quad.pass.slot].ctrl.src_mask_fill;
      warp_1 <= geo_mode_0 inside {GEO_IPT, GEO_MESH};
      transpose_1 <= cfg.cfg.slot[lanes.quad.pass.slot].ctrl.transpose;
      // A bypassed polyphase filter samples the 1-tap choice whatever the lengths
      length_x_1 <= polyphase_bypass_0 ? FILTER_1TAP :
          cfg.cfg.slot[lanes.quad.pass.slot].sclr.length_x;
      length_y_1 <= polyphase_bypass_0 ? FILTER_1TAP :
          cfg.cfg.slot[lanes.quad.pass.slot].sclr.length_y;
    end
  end

  // Stage 2: first taps, phases, fill and clamp box
  afl_geom_quad_t item_2;
  logic warp_2;
  logic [3:0] block_x_2;
  logic [3:0] block_y_2;
  logic [PPC-1:0] lanes_2;
  logic [PPC-1:0] fill_2;
  afl_tap_t [PPC-1:0] tap_x_2;
  afl_tap_t [PPC-1:0] tap_y_2;
  logic [PPC-1:0][PHASE_W-1:0] phase_x_2;
  logic [PPC-1:0][PHASE_W-1:0] phase_y_2;
  logic transpose_2;
  afl_box_t clamp_2;

  always_ff @(posedge clk) begin
    if (enable) begin
      item_2 <= item_1;
      warp_2 <= warp_1;
      block_x_2 <= warp_1 ? 4'd4 : block(length_x_1);
      block_y_2 <= warp_1 ? 4'd4 : block(length_y_1);
      lanes_2 <= lanes_1;
      transpose_2 <= warp_1 ? 1'b0 : transpose_1;
      for (int lane = 0; lane < PPC; lane++) begin
        afl_tap_t int_x;
        afl_tap_t int_y;
        afl_pos_t round_x;
        afl_pos_t round_y;
        logic outside;
        int_x   = afl_tap_t'(pos_x_1[lane] >>> POS_FRAC_W);
        int_y   = afl_tap_t'(pos_y_1[lane] >>> POS_FRAC_W);
        // Warp taps start one column left of the position rounded to a phase
        round_x = pos_x_1[lane] + WarpBias;
        round_y = pos_y_1[lane] + WarpBias;
        if (warp_1) begin
          tap_x_2[lane]   <= afl_tap_t'(round_x >>> POS_FRAC_W);
          tap_y_2[lane]   <= afl_tap_t'(round_y >>> POS_FRAC_W);
          phase_x_2[lane] <= round_x[POS_FRAC_W-1-:PHASE_W];
          phase_y_2[lane] <= round_y[POS_FRAC_W-1-:PHASE_W];
        end else begin
          // A 1-tap filter rounds to the nearer column at phase 16
          if (length_x_1 == FILTER_1TAP) begin
            tap_x_2[lane] <= int_x + afl_tap_t'(pos_x_1[lane][POS_FRAC_W-1]);
          end else begin
            tap_x_2[lane] <= int_x - tap_back(length_x_1);
          end
          if (length_y_1 == FILTER_1TAP) begin
            tap_y_2[lane] <= int_y + afl_tap_t'(pos_y_1[lane][POS_FRAC_W-1]);
          end else begin
            tap_y_2[lane] <= int_y - tap_back(length_y_1);
          end
          phase_x_2[lane] <= pos_x_1[lane][POS_FRAC_W-1-:PHASE_W];
          phase_y_2[lane] <= pos_y_1[lane][POS_FRAC_W-1-:PHASE_W];
        end
        outside = pos_x_1[lane] < fill_left_1 || pos_x_1[lane] >= fill_right_1 ||
            pos_y_1[lane] < fill_top_1 || pos_y_1[lane] >= fill_bottom_1;
        fill_2[lane] <= (src_mask_fill_1 && outside) || (warp_1 && invalid_1[lane]);
      end
      clamp_2.x0 <= src_1.left[31:POS_FRAC_W];
      clamp_2.y0 <= src_1.top[31:POS_FRAC_W];
      clamp_2.x1 <= src_1.right[31:POS_FRAC_W] + COORD_W'(|src_1.right[POS_FRAC_W-1:0]);
      clamp_2.y1 <= src_1.bottom[31:POS_FRAC_W] + COORD_W'(|src_1.bottom[POS_FRAC_W-1:0]);
    end
  end

  // Stage 3: taps clamped to a block of the source box
  always_ff @(posedge clk) begin
    if (enable) begin
      taps.quad <= item_2;
      taps.warp <= warp_2;
      taps.block_x <= block_x_2;
      taps.block_y <= block_y_2;
      taps.lanes <= lanes_2;
      taps.fill <= fill_2 & lanes_2;
      for (int lane = 0; lane < PPC; lane++) begin
        taps.tap_x[lane] <= clamp_block(tap_x_2[lane], clamp_2.x0, clamp_2.x1 - 1'b1, block_x_2);
        taps.tap_y[lane] <= clamp_block(tap_y_2[lane], clamp_2.y0, clamp_2.y1 - 1'b1, block_y_2);
      end
      taps.phase_x <= phase_x_2;
      taps.phase_y <= phase_y_2;
      taps.transpose <= transpose_2;
      taps.clamp <= clamp_2;
    end
  end

  assign taps_valid = valid_q[Stages-1];

endmodule
