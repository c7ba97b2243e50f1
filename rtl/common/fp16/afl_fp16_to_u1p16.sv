// FP16 alpha to a U1.16 factor, round-half-up(clamp(a, 0, 1) x 65536)
module afl_fp16_to_u1p16 (
    input  logic                              clk,
    input  logic                              en,
    input  logic [                      15:0] value,
    output logic [afl_fp16_pkg::FACTOR_W-1:0] factor
);
  import afl_fp16_pkg::*;

  localparam logic [FP16_EXP_W-1:0] ExponentOne = 5'd15;

  logic [FP16_EXP_W-1:0] exponent;
  logic [FP16_MAN_W:0] significand;
  logic [FP16_EXP_W-1:0] shift;
  logic [24:0] scaled;
  logic [FACTOR_W-1:0] rounded;
  logic is_nan;

  // value x 2^24 = significand << shift, the factor is that over 2^8
  assign exponent = value[14:10];
  assign significand = {exponent != '0, value[9:0]};
  assign shift = exponent == '0 ? '0 : exponent - 5'd1;
  assign scaled = 25'(significand) << shift;
  assign rounded = FACTOR_W'((scaled + 25'd128) >> 8);
  assign is_nan = exponent == '1 && value[9:0] != '0;

  // NaN, negatives and -0 give 0; 1.0 and above, +Inf included, give 65536
  always_ff @(posedge clk) begin
    if (en) begin
      if (is_nan || value[15]) begin
        factor <= '0;
      end else if (exponent >= ExponentOne) begin
        factor <= FACTOR_ONE;
      end else begin
        factor <= rounded;
      end
    end
  end

endmodule
