// Resampler widths and the block floating point helpers of its filters
package afl_rsmp_pkg;
  import afl_pkg::*;
  import afl_src_pkg::*;
  import afl_rsmp_coef_pkg::*;

  // Footprint lane blocks are at most 5x5 taps, and strip filters have up to ten
  localparam int unsigned BLOCK = 5;
  localparam int unsigned BLOCK_W = $clog2(BLOCK);
  localparam int unsigned LONG_TAPS = 2 * BLOCK;
  localparam int unsigned TAP_COEF_W = 10;
  localparam int unsigned EXP_W = 5;
  localparam int unsigned GUARD_BITS = 4;
  localparam int unsigned ALIGN_W = 16;
  localparam int unsigned PROD_W = SRC_COMP_W + TAP_COEF_W;
  localparam int unsigned SUM_W = PROD_W + 3;
  localparam int unsigned CONV_SUM_W = SUM_W + 3;
  localparam int unsigned ADJUST_W = 9;
  localparam int unsigned GAIN_W = CONV_SUM_W + ADJUST_W + 1;
  localparam int unsigned WIDE_W = 48;
  localparam int unsigned MSB_W = $clog2(WIDE_W);
  localparam int unsigned SCALE_W = 8;
  localparam int unsigned THRESH_W = 12;

  // Separable sums are S 2^(E - 37) and convolution gains F S 2^(E - 37 - L).
  // Enhanced FP16 sums are kept 2^5 finer, where thresholds of
  // T 2^(30 + L - E) and the center A 2^(13 + L) are whole numbers.
  localparam int unsigned SEP_SCALE_BIAS = 37;
  localparam int unsigned SEP_SHIFT = 8;
  localparam int unsigned FINE_BITS = 5;
  localparam int unsigned FINE_THRESH_BIAS = 30;
  localparam int unsigned FINE_CENTER_SHIFT = 13;

  localparam logic [FP16_W-1:0] FP16_QNAN = 16'h7E00;
  localparam logic [FP16_W-1:0] FP16_POS_INF = 16'h7C00;
  localparam logic [FP16_W-1:0] FP16_NEG_INF = 16'hFC00;

  localparam logic signed [SRC_COMP_W-1:0] CODE_MAX = {1'b0, {(SRC_COMP_W - 1) {1'b1}}};
  localparam logic signed [SRC_COMP_W-1:0] CODE_MIN = {1'b1, {(SRC_COMP_W - 1) {1'b0}}};
  localparam logic signed [SRC_COMP_W-1:0] CLAMP_WIDE_LOW = -20'sd98303;
  localparam logic signed [SRC_COMP_W-1:0] CLAMP_WIDE_HIGH = 20'sd163837;
  localparam logic signed [SRC_COMP_W-1:0] CLAMP_UNIT_HIGH = 20'sd65535;

  typedef logic signed [TAP_COEF_W-1:0] coef_t;
  typedef coef_t [LONG_TAPS-1:0] coef_row_t;
  typedef logic signed [SRC_COMP_W-1:0] code_t;
  typedef logic signed [ALIGN_W-1:0] aligned_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic signed [SCALE_W-1:0] scale_t;

  // Special values met among the taps of one sum
  typedef struct packed {
    logic nan;
    logic pos_inf;
    logic neg_inf;
  } special_t;

  // A tap sum's largest exponent and its specials
  typedef struct packed {
    logic [EXP_W-1:0] exponent;
    special_t         special;
  } tap_class_t;

  // Slot from the setup stages to the lane filters
  typedef struct packed {
    logic [PPC-1:0]                                 lanes;
    afl_src_rec_t                                   rec;
    logic                                           nofetch;
    afl_src_pixel_t [PPC-1:0][BLOCK-1:0][BLOCK-1:0] block;
    coef_t [PPC-1:0][BLOCK-1:0][BLOCK-1:0]          coef_h;
    coef_t [PPC-1:0][BLOCK-1:0]                     coef_v;
    logic [PPC-1:0]                                 one_x;
    logic [PPC-1:0]                                 one_y;
    logic [PPC-1:0][BLOCK_W-1:0]                    near_row;
    logic [PPC-1:0][BLOCK_W-1:0]                    near_col;
    logic                                           fp16;
    logic                                           conv;
    logic                                           bypass;
    logic                                           clamp_unit;
  } filter_slot_t;

  // Strip buffer: a ring of source rows filtered horizontally at the pass's
  // destination columns, two banks of quads per row (widths shared with the
  // geometry engine are in afl_src_pkg)
  localparam int unsigned STRIP_SLOT_W = $clog2(STRIP_ROWS);
  localparam int unsigned STRIP_COUNT_W = 12;

  typedef logic [STRIP_SLOT_W-1:0] strip_slot_t;
  typedef logic [STRIP_COUNT_W-1:0] strip_count_t;

  // One clock of horizontal results: two quads of one row of a band
  typedef struct packed {
    logic [STRIP_BAND_W-1:0]    band_rows;
    logic [STRIP_BAND_W-1:0]    band_row;
    logic                       band_last;
    logic [STRIP_PAIR_W-1:0]    pair;
    logic [1:0]                 quad_en;
    afl_src_pixel_t [2*PPC-1:0] pixel;
  } strip_beat_t;

  // Horizontal stage: a window of the last four footprint segments of
  // every band row, and one plan a clock naming the results to write. Four
  // segments hold any 25 consecutive columns, which a pair of 10-tap
  // results at 2:1 and a quad at 4:1 need.

  typedef struct packed {
    logic                                 take;
    logic                                 write;
    logic [STRIP_BAND_W-1:0]              band_rows;
    logic [STRIP_BAND_W-1:0]              band_row;
    logic                                 band_last;
    logic [STRIP_PAIR_W-1:0]              pair;
    logic [1:0]                           quad_en;
    logic [2*PPC-1:0][STRIP_WINDOW_W-1:0] offset;
    coef_t [2*PPC-1:0][LONG_TAPS-1:0]     coef;
    logic                                 one;
    logic                                 fp16;
  } strip_plan_t;

  // One destination quad for the vertical stage. Rows are counted from the
  // pass's first walked row. Tap k reads row first + k (first - k with
  // descend), clamped to the pass's rows, and rows below hand_back are not
  // read again by the pass.
  typedef struct packed {
    logic                    nofetch;
    logic                    pass_last;
    strip_row_t              rows;
    strip_row_t              hand_back;
    strip_first_t            first;
    logic [STRIP_TAP_W-1:0]  span;
    logic                    descend;
    logic                    one;
    coef_t [LONG_TAPS-1:0]   coef;
    logic [STRIP_QUAD_W-1:0] quad;
    logic                    fp16;
    logic                    clamp_unit;
    afl_src_dest_t           dest;
  } strip_item_t;

  // FP16 specials under the horizontal taps of each lane of a plan or a
  // beat, before the slot's handling mode
  typedef afl_fp16_warn_t [2*PPC-1:0] strip_special_t;

  // Plans and quads as the geometry engine gives them, with phases in place
  // of coefficients
  typedef struct packed {
    logic                                 take;
    logic                                 write;
    logic [STRIP_BAND_W-1:0]              band_rows;
    logic [STRIP_BAND_W-1:0]              band_row;
    logic                                 band_last;
    logic [STRIP_PAIR_W-1:0]              pair;
    logic [1:0]                           quad_en;
    logic [2*PPC-1:0][STRIP_WINDOW_W-1:0] offset;
    logic [2*PPC-1:0][PHASE_W-1:0]        phase;
    logic [SLOT_W-1:0]                    slot;
    logic                                 one;
    logic                                 fp16;
    strip_special_t                       special;
  } strip_phase_plan_t;


  // Ring slot of a row count: 16 is 4 modulo 12, so three folds bring any
  // count below 32
  function automatic strip_slot_t strip_slot_of(input logic [STRIP_ROW_W:0] count);
    logic [8:0] first_fold;
    logic [6:0] second_fold;
    logic [4:0] third_fold;
    first_fold  = 9'({count[STRIP_ROW_W:4], 2'b00}) + 9'(count[3:0]);
    second_fold = 7'({first_fold[8:4], 2'b00}) + 7'(first_fold[3:0]);
    third_fold  = 5'({second_fold[6:4], 2'b00}) + 5'(second_fold[3:0]);
    if (third_fold >= 5'd24) begin
      third_fold = third_fold - 5'd24;
    end else if (third_fold >= 5'd12) begin
      third_fold = third_fold - 5'd12;
    end
    return STRIP_SLOT_W'(third_fold);
  endfunction

  // FP16 exponent, subnormals with exponent 1. The helper takes a whole
  // 20-bit component and reads the FP16 bits it needs.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [EXP_W-1:0] fp16_exponent(input afl_comp_t word);
    return word[14:10] == '0 ? EXP_W'(1) : word[14:10];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Class of one tap that takes part in a sum
  function automatic tap_class_t tap_class(input afl_comp_t word, input coef_t coef,
                                           input logic fp16);
    tap_class_t result;
    result = '0;
    if (fp16 && coef != '0) begin
      if (afl_fp16_pkg::fp16_is_nan(word[14:0])) begin
        result.special.nan = 1'b1;
      end else if (afl_fp16_pkg::fp16_is_inf(word[14:0])) begin
        result.special.pos_inf = word[15] == coef[TAP_COEF_W-1];
        result.special.neg_inf = word[15] != coef[TAP_COEF_W-1];
      end else begin
        result.exponent = fp16_exponent(word);
      end
    end
    return result;
  endfunction

  function automatic tap_class_t class_merge(input tap_class_t left, input tap_class_t right);
    tap_class_t result;
    result.exponent = left.exponent > right.exponent ? left.exponent : right.exponent;
    result.special  = left.special | right.special;
    return result;
  endfunction

  // Tap aligned to the sum's exponent with four guard bits, truncated toward minus infinity
  function automatic code_t tap_align(input afl_comp_t word, input logic [EXP_W-1:0] exponent,
                                      input logic fp16);
    aligned_t magnitude;
    aligned_t signed_value;
    aligned_t shifted;
    logic [EXP_W-1:0] distance;
    if (!fp16) begin
      return code_t'(word);
    end
    magnitude = aligned_t'({word[14:10] != '0, word[9:0], GUARD_BITS'(0)});
    signed_value = word[15] ? -magnitude : magnitude;
    distance = exponent - fp16_exponent(word);
    shifted = signed_value >>> distance;
    return code_t'(shifted);
  endfunction

  // Final FP16 of a sum with specials, where finite sums were rounded already
  function automatic logic [FP16_W-1:0] special_value(input special_t special,
                                                      input logic [FP16_W-1:0] finite);
    if (special.nan || (special.pos_inf && special.neg_inf)) begin
      return FP16_QNAN;
    end else if (special.pos_inf) begin
      return FP16_POS_INF;
    end else if (special.neg_inf) begin
      return FP16_NEG_INF;
    end
    return finite;
  endfunction

  // Index of the leading one of a magnitude
  function automatic logic [MSB_W-1:0] leading_one(input logic [WIDE_W-1:0] magnitude);
    logic [MSB_W-1:0] position;
    position = '0;
    for (int bit_index = 0; bit_index < WIDE_W; bit_index++) begin
      if (magnitude[bit_index]) begin
        position = MSB_W'(bit_index);
      end
    end
    return position;
  endfunction

  // Magnitude times 2^scale to FP16, nearest even, subnormals kept, overflow to infinity
  function automatic logic [FP16_W-1:0] fp16_round(
      input logic sign, input logic [WIDE_W-1:0] magnitude, input logic [MSB_W-1:0] msb,
      input scale_t scale);
    logic signed [SCALE_W+1:0] lsb_exp;
    logic signed [SCALE_W+1:0] shift;
    // Only the twelve bits at the rounding point survive the shift
    /* verilator lint_off UNUSEDSIGNAL */
    logic [WIDE_W-1:0] kept;
    /* verilator lint_on UNUSEDSIGNAL */
    logic guard;
    logic sticky;
    logic [11:0] mantissa;
    logic signed [SCALE_W+1:0] biased;
    if (magnitude == '0) begin
      return '0;
    end
    lsb_exp = (SCALE_W + 2)'(msb) + (SCALE_W + 2)'(scale) - 10'sd10;
    if (lsb_exp < -10'sd24) begin
      lsb_exp = -10'sd24;
    end
    shift  = lsb_exp - (SCALE_W + 2)'(scale);
    kept   = '0;
    guard  = 1'b0;
    sticky = 1'b0;
    if (shift <= 0) begin
      kept = magnitude << (-shift);
    end else begin
      kept   = magnitude >> shift;
      guard  = (magnitude & (WIDE_W'(1) << (shift - 1))) != '0;
      sticky = (magnitude & ((WIDE_W'(1) << (shift - 1)) - 1'b1)) != '0;
    end
    mantissa = kept[11:0] + 12'(guard && (sticky || kept[0]));
    if (mantissa[11]) begin
      mantissa = 12'h400;
      lsb_exp  = lsb_exp + 1'b1;
    end
    if (!mantissa[10]) begin
      return {sign, 5'd0, mantissa[9:0]};
    end
    biased = lsb_exp + 10'sd25;
    if (biased >= 10'sd31) begin
      return {sign, 5'h1F, 10'd0};
    end
    return {sign, biased[4:0], mantissa[9:0]};
  endfunction

  // Fixed-point result: round half up, shift, saturate to 20 bits
  function automatic code_t code_round(input wide_t value, input logic [4:0] shift);
    wide_t rounded;
    rounded = (value + (wide_t'(1) <<< (shift - 1'b1))) >>> shift;
    if (rounded > wide_t'(CODE_MAX)) begin
      return CODE_MAX;
    end else if (rounded < wide_t'(CODE_MIN)) begin
      return CODE_MIN;
    end
    return code_t'(rounded);
  endfunction

  function automatic code_t code_saturate(input logic signed [SRC_COMP_W:0] value);
    if (value > (SRC_COMP_W + 1)'(CODE_MAX)) begin
      return CODE_MAX;
    end else if (value < (SRC_COMP_W + 1)'(CODE_MIN)) begin
      return CODE_MIN;
    end
    return code_t'(value);
  endfunction

  // Step limits of the default coefficient bands
  localparam logic [31:0] STEP_ONE = 32'h0001_0000;
  localparam logic [31:0] STEP_TWO = 32'h0002_0000;

  // Default coefficient band of a step: 1:1, 2:1 or 4:1
  function automatic logic [1:0] step_band(input logic [31:0] step);
    if (step <= STEP_ONE) begin
      return 2'd0;
    end else if (step <= STEP_TWO) begin
      return 2'd1;
    end
    return 2'd2;
  endfunction

  // Default polyphase row of a filter length, step band and phase
  function automatic coef_row_t default_coef(input afl_filter_len_e length, input logic [1:0] band,
                                             input logic [PHASE_W-1:0] phase);
    coef_row_t row;
    row = '0;
    case (length)
      FILTER_1TAP: row[0] = coef_t'(256);
      FILTER_2TAP: begin
        row[0] = coef_t'(256 - 8 * int'(phase));
        row[1] = coef_t'(8 * int'(phase));
      end
      FILTER_5TAP: begin
        for (int tap = 0; tap < BLOCK; tap++) begin
          case (band)
            2'd0: row[tap] = DEFAULT_5TAP[0][phase][tap];
            2'd1: row[tap] = DEFAULT_5TAP[1][phase][tap];
            default: row[tap] = DEFAULT_5TAP[2][phase][tap];
          endcase
        end
      end
      default: begin
        for (int tap = 0; tap < LONG_TAPS; tap++) begin
          case (band)
            2'd0: row[tap] = DEFAULT_10TAP[0][phase][tap];
            2'd1: row[tap] = DEFAULT_10TAP[1][phase][tap];
            default: row[tap] = DEFAULT_10TAP[2][phase][tap];
          endcase
        end
      end
    endcase
    return row;
  endfunction

endpackage
