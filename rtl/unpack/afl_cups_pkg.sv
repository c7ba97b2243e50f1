// YUV formats, kept chroma windows and upsampling taps
package afl_cups_pkg;
  import afl_pkg::*;

  localparam int unsigned CUPS_TAPS = 5;
  localparam int unsigned CUPS_COEF_W = 10;
  localparam int unsigned CUPS_ENTRIES = 2;
  localparam int unsigned CUPS_WIN_COLS = 32;
  localparam int unsigned CUPS_WIN_COL_W = $clog2(CUPS_WIN_COLS);
  localparam int unsigned CUPS_WIN_ROWS = 5;
  localparam int unsigned CUPS_VROWS = 2 * CUPS_WIN_ROWS;
  localparam int unsigned CUPS_VROW_W = $clog2(CUPS_VROWS);
  localparam int unsigned CUPS_SPAN = 9;
  localparam int unsigned CUPS_SPAN_W = $clog2(CUPS_SPAN);
  localparam int unsigned CUPS_ROWS = 3;
  localparam int unsigned CUPS_BOUND_W = 9;
  localparam int unsigned CUPS_POS_W = COORD_W + 3;
  localparam int unsigned SAMPLE_W = 16;

  // Upsampled chroma limits
  localparam int signed V_MAX = 2 ** (SRC_COMP_W - 1) - 1;
  localparam int signed V_MIN = -(2 ** (SRC_COMP_W - 1));
  localparam int signed WIDE_MAX = 163837;
  localparam int signed WIDE_MIN = -98303;
  localparam int signed UNIT_MAX = 65535;

  typedef logic signed [CUPS_COEF_W-1:0] afl_cups_coef_t;
  typedef afl_cups_coef_t [CUPS_TAPS-1:0] afl_cups_weights_t;
  typedef logic signed [CUPS_POS_W-1:0] afl_cups_pos_t;
  typedef logic [SAMPLE_W-1:0] afl_sample_t;

  // YUV format of a slot
  typedef enum logic [1:0] {
    DEPTH_8  = 2'd0,
    DEPTH_10 = 2'd1,
    DEPTH_12 = 2'd2,
    DEPTH_16 = 2'd3
  } afl_depth_e;

  typedef struct packed {
    logic       yuv;
    logic       planar;
    logic       sub_x;
    logic       sub_y;
    afl_depth_e depth;
    logic       msb_aligned;  // value in the upper bits of a 16-bit sample
    logic       narrow;       // 16 pairs per window row (semi-planar, 10 to 16 bits)
  } afl_cups_fmt_t;

  // Upsampler fields of a slot, picked when a footprint enters unpack
  typedef struct packed {
    afl_cups_fmt_t     fmt;
    logic              replicate;
    logic [1:0]        siting_x;
    logic [1:0]        siting_y;
    afl_filter_len_e   length_x;
    afl_filter_len_e   length_y;
    logic              coeff_override;
    logic [19:0][15:0] coeff;
  } afl_cups_slot_t;

  // Window read: which kept window it fills and the chroma box relative to it
  typedef struct packed {
    logic                           entry;
    logic signed [CUPS_BOUND_W-1:0] col_low;
    logic signed [CUPS_BOUND_W-1:0] col_high;
    logic signed [CUPS_BOUND_W-1:0] row_low;
    logic signed [CUPS_BOUND_W-1:0] row_high;
  } afl_cups_win_t;

  // Upsampler plan of one luma footprint: for each column the taps in the
  // span of nine window columns from `base`, for each row the taps among the
  // ten stacked window rows
  typedef struct packed {
    logic [CUPS_TAPS-1:0][CUPS_SPAN_W-1:0] index;
    afl_cups_weights_t                     weight;
  } afl_cups_col_t;

  typedef struct packed {
    logic [CUPS_TAPS-1:0][CUPS_VROW_W-1:0] vrow;
    afl_cups_weights_t                     weight;
  } afl_cups_row_t;

  typedef struct packed {
    logic                        top;
    logic                        bottom;
    logic [CUPS_WIN_COL_W-1:0]   base;
    logic [CUPS_WIN_COL_W-1:0]   last_col;
    afl_cups_col_t [FP_COLS-1:0] col;
    afl_cups_row_t [FP_ROWS-1:0] row;
    logic [2:0]                  row_first;
    logic [2:0]                  row_last;
  } afl_cups_plan_t;

  // Taps of one axis: first tap position and the phase's weights
  typedef struct packed {
    afl_cups_pos_t     first;
    afl_cups_weights_t weight;
  } afl_cups_axis_t;

  function automatic afl_cups_fmt_t cups_format(input afl_format_e format);
    afl_cups_fmt_t fmt;
    fmt = '0;
    fmt.yuv = 1'b1;
    case (format)
      FMT_Y8_UV8_444, FMT_Y8_UV8_422, FMT_Y8_UV8_420: fmt.depth = DEPTH_8;
      FMT_Y8_U8_V8_444, FMT_Y8_U8_V8_422, FMT_Y8_U8_V8_420: begin
        fmt.depth  = DEPTH_8;
        fmt.planar = 1'b1;
      end
      FMT_Y10_UV10_444, FMT_Y10_UV10_422, FMT_Y10_UV10_420: begin
        fmt.depth = DEPTH_10;
        fmt.msb_aligned = 1'b1;
        fmt.narrow = 1'b1;
      end
      FMT_Y10_U10_V10_444, FMT_Y10_U10_V10_422, FMT_Y10_U10_V10_420: begin
        fmt.depth  = DEPTH_10;
        fmt.planar = 1'b1;
      end
      FMT_Y12_UV12_444, FMT_Y12_UV12_422, FMT_Y12_UV12_420: begin
        fmt.depth = DEPTH_12;
        fmt.msb_aligned = 1'b1;
        fmt.narrow = 1'b1;
      end
      FMT_Y12_U12_V12_444, FMT_Y12_U12_V12_422, FMT_Y12_U12_V12_420: begin
        fmt.depth  = DEPTH_12;
        fmt.planar = 1'b1;
      end
      FMT_Y16_VU16_444, FMT_Y16_VU16_422, FMT_Y16_VU16_420: begin
        fmt.depth  = DEPTH_16;
        fmt.narrow = 1'b1;
      end
      FMT_Y16_U16_V16_444, FMT_Y16_U16_V16_422, FMT_Y16_U16_V16_420: begin
        fmt.depth  = DEPTH_16;
        fmt.planar = 1'b1;
      end
      default: fmt.yuv = 1'b0;
    endcase
    case (format)
      FMT_Y8_UV8_422, FMT_Y8_U8_V8_422, FMT_Y10_UV10_422, FMT_Y10_U10_V10_422, FMT_Y12_UV12_422,
          FMT_Y12_U12_V12_422, FMT_Y16_VU16_422, FMT_Y16_U16_V16_422:
      fmt.sub_x = 1'b1;
      FMT_Y8_UV8_420, FMT_Y8_U8_V8_420, FMT_Y10_UV10_420, FMT_Y10_U10_V10_420, FMT_Y12_UV12_420,
          FMT_Y12_U12_V12_420, FMT_Y16_VU16_420, FMT_Y16_U16_V16_420: begin
        fmt.sub_x = 1'b1;
        fmt.sub_y = 1'b1;
      end
      default: ;
    endcase
    return fmt;
  endfunction

  // Helpers read only part of the format
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic afl_cups_slot_t cups_slot(input afl_slot_cfg_t slot);
    afl_cups_slot_t fields;
    fields.fmt = cups_format(slot.fmt.pixel_format);
    fields.replicate = slot.ctrl.bit_pad_mode == BIT_PAD_MSB;
    fields.siting_x = slot.fmt.chroma_loc_h;
    fields.siting_y = slot.fmt.chroma_loc_v;
    fields.length_x = slot.sclr.chroma_length_x;
    fields.length_y = slot.sclr.chroma_length_y;
    fields.coeff_override = slot.ctrl.cups_coeff_override;
    fields.coeff = slot.cups_coeff;
    return fields;
  endfunction

  // Samples per window row
  function automatic int unsigned window_cols(input afl_cups_fmt_t fmt);
    return fmt.narrow ? CUPS_WIN_COLS / 2 : CUPS_WIN_COLS;
  endfunction

  // Sample value to a 16-bit code
  function automatic afl_sample_t widen(input afl_sample_t raw, input afl_cups_fmt_t fmt,
                                        input logic replicate);
    case (fmt.depth)
      DEPTH_8: return replicate ? {raw[7:0], raw[7:0]} : {raw[7:0], 8'h00};
      DEPTH_10: begin
        logic [9:0] value;
        value = fmt.msb_aligned ? raw[15:6] : raw[9:0];
        return replicate ? {value, value[9:4]} : {value, 6'h00};
      end
      DEPTH_12: begin
        logic [11:0] value;
        value = fmt.msb_aligned ? raw[15:4] : raw[11:0];
        return replicate ? {value, value[11:8]} : {value, 4'h0};
      end
      default: return raw;
    endcase
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Default 5-tap weights per phase
  function automatic afl_cups_weights_t default_weights(input logic [1:0] phase);
    case (phase)
      2'd0: return {10'sd0, 10'sd0, 10'sd256, 10'sd0, 10'sd0};
      2'd1: return {-10'sd8, 10'sd64, 10'sd216, -10'sd16, 10'sd0};
      2'd2: return {10'sd0, -10'sd16, 10'sd144, 10'sd144, -10'sd16};
      default: return {10'sd0, -10'sd16, 10'sd216, 10'sd64, -10'sd8};
    endcase
  endfunction

  // Override weights of a phase from CupsFilterCoeff
  function automatic afl_cups_weights_t override_weights(input logic [19:0][15:0] coeff,
                                                         input logic [1:0] phase);
    afl_cups_weights_t weight;
    for (int k = 0; k < CUPS_TAPS; k++) begin
      weight[k] = coeff[CUPS_TAPS*phase+k][CUPS_COEF_W-1:0];
    end
    return weight;
  endfunction

  // Taps of chroma position `pos` (a luma column or row) on one axis
  function automatic afl_cups_axis_t axis_taps(
      input afl_cups_pos_t pos, input logic sub, input logic [1:0] siting,
      input afl_filter_len_e length, input logic override, input logic [19:0][15:0] coeff);
    afl_cups_axis_t axis;
    afl_cups_pos_t quarter;
    logic [1:0] phase;
    quarter = (pos <<< 1) - afl_cups_pos_t'(siting);
    phase   = quarter[1:0];
    if (!sub) begin
      axis.first  = pos - 2;
      axis.weight = default_weights(2'd0);
    end else if (length == FILTER_5TAP) begin
      axis.first  = ((quarter + 2) >>> 2) - 2;
      axis.weight = override ? override_weights(coeff, phase) : default_weights(phase);
    end else begin
      axis.first = (quarter >>> 2) - 2;
      axis.weight = '0;
      axis.weight[2] = afl_cups_coef_t'(256 - 64 * int'(phase));
      axis.weight[3] = afl_cups_coef_t'(64 * int'(phase));
    end
    return axis;
  endfunction

  // First tap that may carry weight, as an offset from the first tap
  function automatic int unsigned reach_low(input logic sub, input afl_filter_len_e length);
    if (!sub) return 2;
    return length == FILTER_5TAP ? 0 : 2;
  endfunction


  // First and last tap with weight; an all-zero filter counts as its middle tap
  function automatic logic [2:0] weight_low(input afl_cups_weights_t weight);
    for (int k = 0; k < CUPS_TAPS; k++) begin
      if (weight[k] != '0) return 3'(k);
    end
    return 3'd2;
  endfunction

  function automatic logic [2:0] weight_high(input afl_cups_weights_t weight);
    for (int k = CUPS_TAPS - 1; k >= 0; k--) begin
      if (weight[k] != '0) return 3'(k);
    end
    return 3'd2;
  endfunction

  // Footprint column or row held to those inside the clamp box
  function automatic logic [2:0] held_index(input logic [2:0] index, input logic [2:0] first,
                                            input logic [2:0] last);
    logic [2:0] held;
    held = index < first ? first : index;
    return held > last ? last : held;
  endfunction

  // Clamp and 8-bit rounding of an upsampled or luma code
  function automatic logic signed [SRC_COMP_W-1:0] out_clamp(input logic signed [31:0] value,
                                                             input logic unit_range);
    int signed low;
    int signed high;
    low  = unit_range ? 0 : WIDE_MIN;
    high = unit_range ? UNIT_MAX : WIDE_MAX;
    if (value < low) return SRC_COMP_W'(low);
    if (value > high) return SRC_COMP_W'(high);
    return SRC_COMP_W'(value);
  endfunction

  function automatic logic signed [SRC_COMP_W-1:0] round_8b(
      input logic signed [SRC_COMP_W-1:0] value, input logic unit_range);
    logic signed [SRC_COMP_W:0] rounded;
    int signed low;
    int signed high;
    low = unit_range ? 0 : WIDE_MIN;
    high = unit_range ? UNIT_MAX : WIDE_MAX;
    rounded = ((SRC_COMP_W + 1)'(value) + 128) >>> 8 <<< 8;
    if (32'(rounded) > high) rounded = rounded - 256;
    if (32'(rounded) < low) rounded = rounded + 256;
    return SRC_COMP_W'(rounded);
  endfunction

endpackage
