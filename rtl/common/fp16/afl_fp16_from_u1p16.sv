// U1.16 factor to FP16, RNE(factor / 65536)
module afl_fp16_from_u1p16 (
    input  logic                              clk,
    input  logic                              en,
    input  logic [afl_fp16_pkg::FACTOR_W-1:0] factor,
    output logic [                      15:0] value
);
  import afl_fp16_pkg::*;

  localparam int unsigned FractionWidth = 16;
  localparam logic [3:0] SubnormalZeros = 4'd14;

  logic [FractionWidth-1:0] fraction_q;
  logic whole_q;
  logic [3:0] zeros_q;
  logic [3:0] zeros;
  logic [FractionWidth-2:0] normalized;
  logic [FP16_EXP_W-1:0] exponent;
  logic round_bit;
  logic sticky;
  logic round_up;
  logic [14:0] magnitude;

  // Leading zeros of the fraction
  always_comb begin
    zeros = 4'd15;
    for (int i = 0; i < FractionWidth; i++) begin
      if (factor[i]) begin
        zeros = 4'(FractionWidth - 1 - i);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      fraction_q <= factor[FractionWidth-1:0];
      whole_q <= factor[FractionWidth];
      zeros_q <= zeros;
    end
  end

  // Normalize and round to nearest even
  assign normalized = (FractionWidth - 1)'(fraction_q << zeros_q);
  assign exponent = FP16_EXP_W'(5'd14 - {1'b0, zeros_q});
  assign round_bit = normalized[4];
  assign sticky = normalized[3:0] != '0;
  assign round_up = round_bit && (sticky || normalized[5]);
  assign magnitude = {exponent, normalized[14:5]} + 15'(round_up);

  // Fractions below 2^-14 are subnormal and exact: fraction x 2^8 quanta of 2^-24.
  always_ff @(posedge clk) begin
    if (en) begin
      if (whole_q) begin
        value <= FP16_ONE;
      end else if (zeros_q >= SubnormalZeros) begin
        value <= {6'b0, fraction_q[1:0], 8'b0};
      end else begin
        value <= {1'b0, magnitude};
      end
    end
  end

endmodule
