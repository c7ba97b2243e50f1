// Fixed-point component code to FP16, RNE(code / 65535)
//
// No divider is needed because 1/65535 = 2^-16 + 2^-32 + 2^-48 + ..., so the
// quotient written in binary is the 16-bit code repeated without end. We
// normalize two copies of the code and round them to 11 significant bits.
module afl_fp16_from_u16 (
    input  logic        clk,
    input  logic        en,
    input  logic [15:0] code,
    output logic [15:0] value
);
  import afl_fp16_pkg::*;

  localparam int unsigned CodeWidth = 16;
  localparam logic [CodeWidth-1:0] CodeOnes = '1;
  localparam logic [3:0] SubnormalZeros = 4'd14;

  logic [CodeWidth-1:0] code_q;
  logic [3:0] zeros_q;
  logic [3:0] zeros;
  logic [FP16_MAN_W:0] normalized;  // mantissa and round bit
  logic [FP16_EXP_W-1:0] exponent;
  logic round_bit;
  logic [14:0] magnitude;

  // Leading zeros
  always_comb begin
    zeros = 4'd15;
    for (int i = 0; i < CodeWidth; i++) begin
      if (code[i]) begin
        zeros = 4'(CodeWidth - 1 - i);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      code_q  <= code;
      zeros_q <= zeros;
    end
  end

  // Normalize and round
  //
  // Correct rounding: the ten mantissa bits and the round bit follow the
  // leading one, which sits in the first copy, so they lie within
  // the 32 bits of two copies. Every later bit belongs to another copy of a
  // nonzero code, so the sticky bit is always 1 and the quotient never lies
  // on a tie. RNE therefore rounds up exactly when the round bit is set.
  // Codes 1 to 3 are subnormal: code x 2^8 x 65536/65535 has a fraction
  // below one half, so the result is code x 2^8 quanta of 2^-24.
  assign normalized = (FP16_MAN_W + 1)'(({code_q, code_q} << zeros_q) >> 20);
  assign exponent   = FP16_EXP_W'(5'd14 - {1'b0, zeros_q});
  assign round_bit  = normalized[0];
  assign magnitude  = {exponent, normalized[FP16_MAN_W:1]} + 15'(round_bit);

  always_ff @(posedge clk) begin
    if (en) begin
      if (code_q == CodeOnes) begin
        value <= FP16_ONE;
      end else if (zeros_q >= SubnormalZeros) begin
        value <= {6'b0, code_q[1:0], 8'b0};
      end else begin
        value <= {1'b0, magnitude};
      end
    end
  end

endmodule
