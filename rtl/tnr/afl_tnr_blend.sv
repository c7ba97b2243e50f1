// Spatial then temporal blend of one channel, and its n-bit output code.
// The code rounds o (2^n - 1) / 65535, computed exactly: with
// x = o (2^n - 1) below 2^26, floor(x / 65535) is (x + (x >> 16) + 1) >> 16,
// and the remainder decides the rounding. The remainder is never exactly
// half, so both round-to-nearest modes agree. Every mode adds a threshold
// to the remainder and rounds up on the carry out of 16 bits: 32768 to
// nearest, the noise for stochastic rounding and 0 to truncate.
module afl_tnr_blend
  import afl_pkg::*;
  import afl_tnr_pkg::*;
(
    input  logic              clk,
    input  logic              beta_blend,
    input  logic              alpha_blend,
    input  logic              beta_rne,     // else half away from zero
    input  logic              alpha_rne,
    input  logic              legacy,       // 12-bit blend results
    input  logic              ten_bit,
    input  afl_round_e        round_mode,
    input  logic       [15:0] noise,        // with the third stage
    input  code16_t           center,
    input  code16_t           filtered,
    input  code16_t           previous,
    input  alpha_t            alpha,
    input  alpha_t            beta,
    output logic       [ 9:0] code
);

  code16_t result_mask;
  assign result_mask = legacy ? 16'hFFF0 : 16'hFFFF;

  // 1: spatial blend
  code16_t spatial_q;
  code16_t previous_q;
  alpha_t  alpha_q;
  always_ff @(posedge clk) begin
    logic signed [39:0] step;
    logic signed [39:0] delta;
    delta = 40'(signed'({1'b0, filtered})) - 40'(signed'({1'b0, center}));
    step =
        round_shift(delta * 40'(signed'({1'b0, beta})), 10, beta_rne ? TNR_RND_RNE : TNR_RND_AFZ);
    spatial_q <= (beta_blend ? 16'(40'(signed'({1'b0, center})) + step) : center) & result_mask;
    previous_q <= previous;
    alpha_q <= alpha;
  end

  // 2: temporal blend
  code16_t blended_q;
  always_ff @(posedge clk) begin
    logic signed [39:0] step;
    logic signed [39:0] delta;
    delta = 40'(signed'({1'b0, previous_q})) - 40'(signed'({1'b0, spatial_q}));
    step = round_shift(delta * 40'(signed'({1'b0, alpha_q})), 10,
                       alpha_rne ? TNR_RND_RNE : TNR_RND_AFZ);
    blended_q <= (alpha_blend ? 16'(40'(signed'({1'b0, spatial_q})) + step) : spatial_q) & result_mask;
  end

  // 3: scaled value and quotient
  logic [16:0] scaled_q;
  logic [ 9:0] quotient_q;
  always_ff @(posedge clk) begin
    logic [25:0] scaled;
    scaled = ten_bit ? (26'(blended_q) << 10) - 26'(blended_q) : (26'(blended_q) << 8) - 26'(blended_q);
    scaled_q   <= scaled[16:0];
    quotient_q <= 10'((scaled + (scaled >> 16) + 26'd1) >> 16);
  end

  // 4: rounding. The remainder and threshold sum below 2^17, so 17 bits
  // of the scaled value are enough.
  logic [16:0] threshold;
  logic round_up;
  logic [9:0] code_q;

  always_comb begin
    case (round_mode)
      ROUND_RHAFZ, ROUND_RHTE: threshold = 17'd32768;
      ROUND_SR: threshold = 17'(noise);
      default: threshold = '0;
    endcase
    round_up = scaled_q - {quotient_q[0], 16'd0} + 17'(quotient_q) + threshold >= 17'h10000;
  end

  always_ff @(posedge clk) begin
    code_q <= quotient_q + 10'(round_up);
  end

  assign code = code_q;

endmodule
