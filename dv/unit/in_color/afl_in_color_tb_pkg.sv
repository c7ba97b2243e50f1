// Direct transfer scalings of the PQ and inverse PQ stages, shared by the
// input colour and LUT lane testbenches
package afl_in_color_tb_pkg;
  import afl_model_pkg::*;

  // Transfer selection 2 of the PQ stage: p = floor(U / 256), 2^24 at the end
  function automatic longint pq_scaling(bit [31:0] x, bit [31:0] norm, bit mirror);
    bit negative;
    bit [127:0] scaled;
    longint p;
    int exponent;
    if (x[30:23] == 8'hFF && x[22:0] != 0) return 0;
    negative = x[31];
    if (negative && !mirror) return 0;
    if (x[30:23] == 8'hFF) begin
      p = 64'sd1 <<< 24;
    end else begin
      exponent = x[30:23] == 0 ? -149 : int'(x[30:23]) - 150;
      scaled = 128'({x[30:23] != 0, x[22:0]}) * 128'(norm);
      scaled = exponent >= 0 ? scaled << exponent : scaled >> (-exponent);
      p = scaled >= (128'd1 << 32) ? 64'sd1 <<< 24 : longint'(scaled >> 8);
    end
    return negative ? -p : p;
  endfunction

  // Transfer selection 2 of the inverse PQ stage: RNE(m S / 2^24) to FP32
  function automatic bit [31:0] inverse_pq_scaling(longint value, bit [15:0] scale, bit mirror);
    bit negate;
    longint unsigned magnitude;
    bit [31:0] result;
    negate = value < 0 && mirror;
    magnitude = value >= 0 ? value : mirror ? -value : 0;
    if (scale[14:10] == 5'h1F) begin
      result = afl_ref_color::widen(scale);
    end else begin
      result = afl_ref_color::round32(
          scale[15],
          128'(magnitude) * 128'({scale[14:10] != 0, scale[9:0]}),
          (scale[14:10] == 0 ? 1 : int'(scale[14:10])) - 49
      );
    end
    return {result[31] ^ negate, result[30:0]};
  endfunction

endpackage
