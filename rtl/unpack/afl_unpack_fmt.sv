// Unpack stage. Every pixel of the footprint is cut into R, G, B and A (YUV
// luma into G) by the slot's pixel format and widened to 16-bit codes by MSB replication or zero
// padding; FP16 pixels keep their bits after the slot's special-value mode.
// Inf and NaN inputs are reported as warnings for the pixels under the taps
// of the lanes the request serves, which we read from the plan in the record.
// A strip segment has no such plan. Its specials go on per pixel to the
// resampler, whose vertical stage knows which lanes read them.
module afl_unpack_fmt
  import afl_pkg::*;
  import afl_src_pkg::*;
  import afl_cups_pkg::*;
  import afl_fp16_pkg::fp16_is_inf;
  import afl_fp16_pkg::fp16_is_nan;
(
    input logic           clk,
    input logic           rst_n,
          afl_cfg_if.unit cfg,

    input logic         enable,
    input logic         in_valid,
    // The upsampler side fields are read by the plan
    /* verilator lint_off UNUSEDSIGNAL */
    input afl_fp_data_t in,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic           out_valid,
    output afl_fp_comp_t   out,
    output afl_fp16_warn_t warn
);

  localparam int unsigned PixelW = FP_PIXEL_BYTES * 8;
  localparam logic [FP16_W-1:0] Fp16Max = 16'h7BFF;
  localparam logic [FP16_W-1:0] Fp16NegMax = 16'hFBFF;
  localparam logic [COMP_W-1:0] Opaque = '1;

  // 8-bit and 10-bit samples to 16-bit codes
  function automatic logic [COMP_W-1:0] widen8(input logic [7:0] value, input logic replicate);
    return replicate ? {value, value} : {value, 8'h00};
  endfunction

  function automatic logic [COMP_W-1:0] widen10(input logic [9:0] value, input logic replicate);
    return replicate ? {value, value[9:4]} : {value, 6'h00};
  endfunction

  function automatic logic [COMP_W-1:0] widen2(input logic [1:0] value, input logic replicate);
    return replicate ? {8{value}} : {value, 14'h0000};
  endfunction

  // FP16 special values
  function automatic logic [FP16_W-1:0] fp16_special(input logic [FP16_W-1:0] value,
                                                     input afl_fp16_mode_e mode);
    logic nan;
    logic infinity;
    nan = fp16_is_nan(value[FP16_W-2:0]);
    infinity = fp16_is_inf(value[FP16_W-2:0]);
    if (mode == FP16_SET_ZERO && (infinity || nan)) begin
      return '0;
    end else if (mode == FP16_CLIP && nan) begin
      return '0;
    end else if (mode == FP16_CLIP && infinity) begin
      return value[15] ? Fp16NegMax : Fp16Max;
    end
    return value;
  endfunction

  // Slot format
  afl_format_e format;
  afl_bit_pad_e pad_mode;
  afl_fp16_mode_e fp16_mode;
  logic replicate;
  afl_cups_fmt_t yuv;
  logic yuv_replicate;
  afl_fp16_warn_t seen;

  assign format = cfg.cfg.slot[in.slot].fmt.pixel_format;
  assign pad_mode = cfg.cfg.slot[in.slot].ctrl.bit_pad_mode;
  assign fp16_mode = cfg.cfg.slot[in.slot].ctrl.fp16_mode;
  // Auto mode replicates RGB and pads YUV
  assign replicate = pad_mode != BIT_PAD_ZERO;
  assign yuv = cups_format(format);
  assign yuv_replicate = pad_mode == BIT_PAD_MSB;

  // Footprint pixels under the filter taps of lanes that use source data
  // Only the lanes and the tap positions are read here
  /* verilator lint_off UNUSEDSIGNAL */
  afl_src_rec_t rec;
  afl_strip_rec_t strip_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PPC-1:0] live;
  int unsigned taps_x;
  int unsigned taps_y;
  logic [FP_PIXELS-1:0] tapped;

  function automatic int unsigned taps(input afl_filter_len_e length);
    case (length)
      FILTER_2TAP: return 2;
      FILTER_5TAP: return 5;
      FILTER_10TAP: return 10;
      default: return 1;
    endcase
  endfunction

  // A request serves the lanes of its own part; warp lanes take 4x4 taps
  assign rec = afl_src_rec_t'(in.rec);
  assign strip_rec = afl_strip_rec_t'(in.rec);
  assign live = rec.plan.part_lanes;
  assign taps_x = rec.plan.warp ? 4 : taps(cfg.cfg.slot[in.slot].sclr.length_x);
  assign taps_y = rec.plan.warp ? 4 : taps(cfg.cfg.slot[in.slot].sclr.length_y);

  // A bypassed filter reads one tap of its block: the LDC block's tap 1 or 2
  // by the phase, the convolution's center, or the 1x1 block of scale mode
  logic bypass;
  logic conv;
  int unsigned lane_x[PPC];
  int unsigned lane_y[PPC];
  int unsigned read_x;
  int unsigned read_y;

  assign bypass = cfg.cfg.slot[in.slot].ctrl.filter_bypass;
  assign conv   = cfg.cfg.slot[in.slot].ctrl.filter_mode == FILTER_CONV2D;
  assign read_x = bypass ? 1 : taps_x;
  assign read_y = bypass ? 1 : taps_y;

  always_comb begin
    for (int lane = 0; lane < PPC; lane++) begin
      lane_x[lane] = int'(rec.plan.col[lane]);
      lane_y[lane] = int'(rec.plan.row[lane]);
      if (bypass && rec.plan.warp) begin
        lane_x[lane] += 1 + int'(rec.plan.phase_x[lane][PHASE_W-1]);
        lane_y[lane] += 1 + int'(rec.plan.phase_y[lane][PHASE_W-1]);
      end else if (bypass && conv) begin
        lane_x[lane] += 2;
        lane_y[lane] += 2;
      end
    end
  end

  always_comb begin
    tapped = '0;
    for (int row = 0; row < FP_ROWS; row++) begin
      for (int col = 0; col < FP_COLS; col++) begin
        for (int lane = 0; lane < PPC; lane++) begin
          if (live[lane] && col >= int'(lane_x[lane])
              && col < int'(lane_x[lane]) + int'(read_x)
              && row >= int'(lane_y[lane])
              && row < int'(lane_y[lane]) + int'(read_y)) begin
            tapped[FP_COLS*row+col] = 1'b1;
          end
        end
      end
    end
  end

  // Pixels
  afl_pixel_t [FP_PIXELS-1:0] pixel;
  afl_fp16_warn_t [FP_PIXELS-1:0] pixel_warn;

  always_comb begin
    for (int index = 0; index < FP_PIXELS; index++) begin
      logic [PixelW-1:0] bytes;
      logic [3:0][7:0] word;
      bytes = in.data[PixelW*index+:PixelW];
      word = bytes[31:0];
      pixel[index] = '0;
      pixel[index][3] = Opaque;
      pixel_warn[index] = '0;
      case (format)
        FMT_A8R8G8B8: begin
          pixel[index][0] = widen8(word[2], replicate);
          pixel[index][1] = widen8(word[1], replicate);
          pixel[index][2] = widen8(word[0], replicate);
          pixel[index][3] = widen8(word[3], replicate);
        end
        FMT_A8B8G8R8: begin
          pixel[index][0] = widen8(word[0], replicate);
          pixel[index][1] = widen8(word[1], replicate);
          pixel[index][2] = widen8(word[2], replicate);
          pixel[index][3] = widen8(word[3], replicate);
        end
        FMT_B8G8R8A8: begin
          pixel[index][0] = widen8(word[1], replicate);
          pixel[index][1] = widen8(word[2], replicate);
          pixel[index][2] = widen8(word[3], replicate);
          pixel[index][3] = widen8(word[0], replicate);
        end
        FMT_R8G8B8A8: begin
          pixel[index][0] = widen8(word[3], replicate);
          pixel[index][1] = widen8(word[2], replicate);
          pixel[index][2] = widen8(word[1], replicate);
          pixel[index][3] = widen8(word[0], replicate);
        end
        FMT_A2R10G10B10: begin
          pixel[index][0] = widen10(bytes[29:20], replicate);
          pixel[index][1] = widen10(bytes[19:10], replicate);
          pixel[index][2] = widen10(bytes[9:0], replicate);
          pixel[index][3] = widen2(bytes[31:30], replicate);
        end
        FMT_FP16_RGBA: begin
          for (int comp = 0; comp < 4; comp++) begin
            logic [FP16_W-1:0] value;
            value = bytes[FP16_W*comp+:FP16_W];
            pixel[index][comp] = fp16_special(value, fp16_mode);
            pixel_warn[index].nan |= fp16_is_nan(value[FP16_W-2:0]);
            pixel_warn[index].pos_inf |= fp16_is_inf(value[FP16_W-2:0]) && !value[15];
            pixel_warn[index].neg_inf |= fp16_is_inf(value[FP16_W-2:0]) && value[15];
          end
        end
        default: begin
          if (yuv.yuv) begin
            afl_sample_t raw;
            raw = yuv.depth == DEPTH_8 ? {8'h00, bytes[7:0]} : bytes[15:0];
            pixel[index][1] = widen(raw, yuv, yuv_replicate);
          end
        end
      endcase
    end
  end

  always_comb begin
    seen = '0;
    for (int index = 0; index < FP_PIXELS; index++) begin
      if (tapped[index] && !strip_rec.strip) begin
        seen |= pixel_warn[index];
      end
    end
  end

  // Output register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      warn <= '0;
    end else begin
      if (enable) begin
        out_valid <= in_valid;
      end
      warn <= '0;
      if (enable && in_valid && !in.nofetch) begin
        warn <= seen;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      for (int index = 0; index < FP_PIXELS; index++) begin
        out.pixel[index] <= src_pixel_widen(pixel[index]);
      end
      out.special <= strip_rec.strip && !in.nofetch ? pixel_warn : '0;
      out.nofetch <= in.nofetch;
      out.slot <= in.slot;
      out.plane <= in.plane;
      out.rec <= in.rec;
    end
  end

endmodule
