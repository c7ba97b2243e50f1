// One component to an n-bit code, rounding q = v (2^n - 1) for an FP16 value
// v clamped to [0, 1], or q = c (2^n - 1) / 65535 for a U0.16 code c. The
// first stage multiplies the code, or the FP16 significand, by 2^n - 1. The
// second shifts an FP16 product left by its exponent, or splits a code
// product into its quotient and a remainder by 65535, so both reach the
// rounding stage with 24 fraction bits. FP16 outputs take the special-value
// mode alongside, with the same latency.
module afl_out_quantize
  import afl_pkg::*;
  import afl_out_pkg::*;
(
    input  logic                        clk,
    input  logic                        en,
    input  logic           [FP16_W-1:0] value,
    input  logic                        fixed,       // value is a U0.16 code, not FP16
    input  afl_out_depth_e              depth,
    input  afl_round_e                  round_mode,
    input  afl_fp16_mode_e              fp16_mode,
    input  logic           [      15:0] noise,       // two clocks after value
    output afl_fp16_warn_t              warn,        // after the first stage
    output logic           [CODE_W-1:0] code,
    output logic           [FP16_W-1:0] fp16_out
);

  localparam int unsigned FracW = 24;
  localparam int unsigned OperandW = 32;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned ProductW = FracW + CODE_W;
  localparam logic [FP16_W-1:0] Fp16Max = 16'h7BFF;
  localparam logic [FP16_W-1:0] Fp16Min = 16'hFBFF;

  function automatic logic [4:0] depth_bits(input afl_out_depth_e setting);
    case (setting)
      DEPTH_2:  return 5'd2;
      DEPTH_10: return 5'd10;
      DEPTH_12: return 5'd12;
      DEPTH_16: return 5'd16;
      default:  return 5'd8;
    endcase
  endfunction

  // Classify
  logic sign;
  logic is_zero;
  logic is_subnormal;
  logic is_inf;
  logic is_nan;

  afl_fp16_class u_class (
      .value       (value),
      .sign        (sign),
      .is_zero     (is_zero),
      .is_subnormal(is_subnormal),
      .is_inf      (is_inf),
      .is_nan      (is_nan)
  );

  // Clamp to [0, 1] as a factor and a shift: 1.0 and above take 1 shifted
  // by 24. NaN and negative values are dropped in the second stage, which
  // keeps their tests off the subtractor's path.
  logic [FP16_W-1:0] factor;
  logic [ShiftW-1:0] shift;
  logic drop;

  assign drop = !fixed && (is_nan || sign);

  always_comb begin
    factor = {5'd0, !is_subnormal && !is_zero, value[9:0]};
    shift  = value[14:10] == 5'd0 ? 5'd0 : value[14:10] - 5'd1;
    if (fixed) begin
      factor = value;
      shift  = '0;
    end else if (value[14:10] >= 5'd15) begin
      factor = 16'd1;
      shift  = 5'(FracW);
    end
  end

  // FP16 special values
  logic [FP16_W-1:0] fp16_handled;

  always_comb begin
    fp16_handled = value;
    if (fp16_mode == FP16_SET_ZERO && (is_inf || is_nan)) begin
      fp16_handled = '0;
    end else if (fp16_mode == FP16_CLIP) begin
      if (is_nan) begin
        fp16_handled = '0;
      end else if (is_inf) begin
        fp16_handled = sign ? Fp16Min : Fp16Max;
      end
    end
  end

  // Factor times 2^n - 1, below 2^32
  logic [OperandW-1:0] multiple;

  assign multiple = (OperandW'(factor) << depth_bits(depth)) - OperandW'(factor);

  // Stage 1
  logic [OperandW-1:0] operand_q;
  logic [ShiftW-1:0] shift_q;
  logic drop_q;
  logic fixed_q;
  afl_round_e round_q;
  logic [FP16_W-1:0] fp16_q1;
  afl_fp16_warn_t warn_q;

  always_ff @(posedge clk) begin
    if (en) begin
      operand_q <= multiple;
      shift_q <= shift;
      drop_q <= drop;
      fixed_q <= fixed;
      round_q <= round_mode;
      fp16_q1 <= fp16_handled;
      warn_q.nan <= is_nan && !fixed;
      warn_q.neg_inf <= is_inf && sign && !fixed;
      warn_q.pos_inf <= is_inf && !sign && !fixed;
    end
  end

  assign warn = warn_q;

  // Stage 2: the FP16 product in place, or the quotient and remainder by
  // 65535. With X = 65536 a + b, X / 65535 = a + (a + b) / 65535 and a + b
  // stays below 2 x 65535, so at most one 65535 comes out of the sum.
  logic [ProductW-1:0] fp16_product;
  logic [15:0] upper;
  logic [15:0] lower;
  logic [15:0] sum;
  logic [16:0] sum_plus_one;
  logic carry;
  logic [15:0] quotient;
  logic [15:0] remainder;
  logic [ProductW-1:0] product_q;
  afl_round_e round_q2;
  logic [FP16_W-1:0] fp16_q2;

  assign fp16_product = drop_q ? '0 : ProductW'(operand_q) << shift_q;
  assign upper = operand_q[31:16];
  assign lower = operand_q[15:0];
  assign sum = upper + lower;
  assign sum_plus_one = 17'(upper) + 17'(lower) + 17'd1;
  assign carry = sum_plus_one[16];
  assign quotient = carry ? upper + 16'd1 : upper;
  assign remainder = carry ? sum_plus_one[15:0] : sum;

  // A remainder is never half of 65535, so the code path sets a low bit to
  // make the half-to-even rule round every upper half up.
  always_ff @(posedge clk) begin
    if (en) begin
      product_q <= fixed_q ? {quotient, remainder, 8'h01} : fp16_product;
      round_q2  <= round_q;
      fp16_q2   <= fp16_q1;
    end
  end

  // Stage 3: round
  logic [CODE_W-1:0] floor_code;
  logic [15:0] fraction;
  logic half;
  logic above_half;
  logic dither_carry;
  logic round_up;
  logic [CODE_W-1:0] code_q;
  logic [FP16_W-1:0] fp16_q3;

  assign floor_code = product_q[FracW+:CODE_W];
  assign fraction = product_q[FracW-1-:16];
  assign half = product_q[FracW-1];
  assign above_half = product_q[FracW-2:0] != '0;
  assign dither_carry = 17'(fraction) + 17'(noise) >= 17'h10000;

  always_comb begin
    case (round_q2)
      ROUND_RHAFZ: round_up = half;
      ROUND_RHTE: round_up = half && (above_half || floor_code[0]);
      ROUND_SR: round_up = dither_carry;
      default: round_up = 1'b0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (en) begin
      code_q  <= floor_code + CODE_W'(round_up);
      fp16_q3 <= fp16_q2;
    end
  end

  assign code = code_q;
  assign fp16_out = fp16_q3;

endmodule
