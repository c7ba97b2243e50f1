// FP16 to an n-bit code, code = round(v (2^n - 1)) for v clamped to [0, 1].
// We write v as M / 2^24 with M an integer up to 2^24, so the product is the
// exact integer (M << n) - M, and the code and rounding remainder are its
// upper and lower bits. The FP16 output path applies the special-value mode
// alongside, with the same latency.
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
    output afl_fp16_warn_t              warn,        // after the first stage
    output logic           [CODE_W-1:0] code,
    output logic           [FP16_W-1:0] fp16_out
);

  localparam int unsigned ScaleW = 25;  // M, 0 to 2^24
  localparam int unsigned FracW = 24;
  // The product stays below 2^34, so the shift may wrap: the difference is
  // exact modulo 2^34.
  localparam int unsigned ProductW = FracW + CODE_W;
  localparam logic [ScaleW-1:0] ScaleOne = ScaleW'(1) << FracW;
  localparam logic [14:0] MagnitudeOne = 15'h3C00;
  localparam logic [FP16_W-1:0] Fp16Max = 16'h7BFF;
  localparam logic [FP16_W-1:0] Fp16Min = 16'hFBFF;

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

  // Clamp to [0, 1] as M
  logic [ScaleW-1:0] scale;
  logic [ScaleW-1:0] significand;

  assign significand = {14'd0, !is_subnormal && !is_zero, value[9:0]};

  always_comb begin
    if (is_nan || sign) begin
      scale = '0;
    end else if (value[14:0] >= MagnitudeOne) begin
      scale = ScaleOne;
    end else if (value[14:10] == 5'd0) begin
      scale = significand;
    end else begin
      scale = significand << (value[14:10] - 5'd1);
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

  // Codes: q2 = floor(2 c (2^n - 1) / 65535), exact for these widths. No code
  // gives a tie, so the half bit alone decides both rounding modes.
  logic [CODE_W+1:0] doubled;
  logic [27:0] twice_product;

  always_comb begin
    case (depth)
      DEPTH_10: twice_product = (28'(value) << 11) - (28'(value) << 1);
      DEPTH_2:  twice_product = (28'(value) << 3) - (28'(value) << 1);
      default:  twice_product = (28'(value) << 9) - (28'(value) << 1);
    endcase
    doubled = (CODE_W + 2)'((twice_product + (twice_product >> 16) + 28'd1) >> 16);
  end

  // Stage 1
  logic [ScaleW-1:0] scale_q;
  logic fixed_q;
  // Twice a 10-bit code is below 2^11.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CODE_W+1:0] doubled_q;
  /* verilator lint_on UNUSEDSIGNAL */
  afl_out_depth_e depth_q;
  afl_round_e round_q;
  logic [FP16_W-1:0] fp16_q1;
  afl_fp16_warn_t warn_q;

  always_ff @(posedge clk) begin
    if (en) begin
      scale_q <= scale;
      fixed_q <= fixed;
      doubled_q <= doubled;
      depth_q <= depth;
      round_q <= round_mode;
      fp16_q1 <= fp16_handled;
      warn_q.nan <= is_nan && !fixed;
      warn_q.neg_inf <= is_inf && sign && !fixed;
      warn_q.pos_inf <= is_inf && !sign && !fixed;
    end
  end

  assign warn = warn_q;

  // Stage 2: M (2^n - 1)
  logic [ProductW-1:0] shifted;
  logic [ProductW-1:0] product_q;
  afl_round_e round_q2;
  logic [FP16_W-1:0] fp16_q2;

  always_comb begin
    case (depth_q)
      DEPTH_10: shifted = ProductW'(scale_q) << 10;
      DEPTH_2:  shifted = ProductW'(scale_q) << 2;
      default:  shifted = ProductW'(scale_q) << 8;
    endcase
  end

  always_ff @(posedge clk) begin
    if (en) begin
      product_q <= fixed_q ? {doubled_q[CODE_W:1], doubled_q[0], {(FracW - 1) {doubled_q[0]}}} :
          shifted - ProductW'(scale_q);
      round_q2 <= round_q;
      fp16_q2 <= fp16_q1;
    end
  end

  // Stage 3: round
  logic [CODE_W-1:0] floor_code;
  logic half;
  logic above_half;
  logic round_up;
  logic [CODE_W-1:0] code_q;
  logic [FP16_W-1:0] fp16_q3;
  assign floor_code = product_q[FracW+:CODE_W];
  assign half = product_q[FracW-1];
  assign above_half = product_q[FracW-2:0] != '0;

  // Stochastic rounding (3) is not built and truncates like mode 0.
  always_comb begin
    case (round_q2)
      ROUND_RHAFZ: round_up = half;
      ROUND_RHTE: round_up = half && (above_half || floor_code[0]);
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
