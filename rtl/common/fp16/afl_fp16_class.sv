// FP16 special-value classification
module afl_fp16_class (
    input  logic [15:0] value,
    output logic        sign,
    output logic        is_zero,
    output logic        is_subnormal,
    output logic        is_inf,
    output logic        is_nan
);
  import afl_fp16_pkg::*;

  logic [FP16_EXP_W-1:0] exponent;
  logic [FP16_MAN_W-1:0] mantissa;
  logic exponent_zero;
  logic exponent_ones;

  assign sign = value[15];
  assign exponent = value[14:10];
  assign mantissa = value[9:0];
  assign exponent_zero = exponent == '0;
  assign exponent_ones = exponent == '1;

  assign is_zero = exponent_zero && mantissa == '0;
  assign is_subnormal = exponent_zero && mantissa != '0;
  assign is_inf = exponent_ones && mantissa == '0;
  assign is_nan = exponent_ones && mantissa != '0;

endmodule
