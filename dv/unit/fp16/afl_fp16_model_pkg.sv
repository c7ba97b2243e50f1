// Behavioural FP16 models for the unit tests, exact integer arithmetic
package afl_fp16_model_pkg;

  // RNE to FP16 of (sign) num / den x 2^-40, for den = 1 or values up to 1.0
  function automatic logic [15:0] rne_fp16(input bit negative, input longint unsigned num,
                                           input longint unsigned den);
    int exponent;
    int max_exponent;
    longint unsigned step;
    longint unsigned quotient;
    longint unsigned remainder;
    logic [15:0] result;
    if (num == 0) begin
      return 16'h0000;
    end
    max_exponent = den == 1 ? 16 : 0;
    if (den == 1 && num >= (64'd1 << 56)) begin
      return {negative, 15'h7C00};
    end
    exponent = -14;
    for (int e = max_exponent; e >= -14; e--) begin
      if ((den << (e + 40)) <= num) begin
        exponent = e;
        break;
      end
    end
    step = den << (exponent + 30);
    quotient = num / step;
    remainder = num % step;
    if (2 * remainder > step || (2 * remainder == step && quotient[0])) begin
      quotient++;
    end
    if (quotient >= 2048) begin
      quotient = quotient / 2;
      exponent++;
    end
    if (quotient < 1024) begin
      result = {1'b0, 5'd0, quotient[9:0]};
    end else if (exponent + 15 >= 31) begin
      result = 16'h7C00;
    end else begin
      result = {1'b0, 5'(exponent + 15), quotient[9:0]};
    end
    result[15] = negative;
    return result;
  endfunction

  function automatic bit is_nan(input logic [15:0] value);
    return value[14:10] == 5'h1F && value[9:0] != 0;
  endfunction

  function automatic bit is_inf(input logic [15:0] value);
    return value[14:10] == 5'h1F && value[9:0] == 0;
  endfunction

  // Finite FP16 magnitude in units of 2^-24
  function automatic longint unsigned units24(input logic [15:0] value);
    if (value[14:10] == 0) begin
      return longint'(value[9:0]);
    end
    return longint'({1'b1, value[9:0]}) << (value[14:10] - 1);
  endfunction

  function automatic real to_real(input logic [15:0] value);
    real magnitude;
    magnitude = real'(units24(value)) / real'(64'd1 << 24);
    return value[15] ? -magnitude : magnitude;
  endfunction

  function automatic logic [15:0] from_u16(input logic [15:0] code);
    return rne_fp16(1'b0, longint'(code) << 40, 65535);
  endfunction

  function automatic logic [15:0] from_u1p16(input logic [16:0] factor);
    return rne_fp16(1'b0, longint'(factor) << 24, 1);
  endfunction

  // round-half-up(clamp(a, 0, 1) x 65536), NaN gives 0
  function automatic logic [16:0] to_u1p16(input logic [15:0] value);
    real scaled;
    if (is_nan(value)) begin
      return 0;
    end
    scaled = to_real(value);
    if (is_inf(value)) begin
      scaled = value[15] ? -1.0 : 2.0;
    end
    if (scaled <= 0.0) begin
      return 0;
    end
    if (scaled >= 1.0) begin
      return 17'h10000;
    end
    return 17'($rtoi($floor(scaled * 65536.0 + 0.5)));
  endfunction

  function automatic logic [16:0] u1p16_mul(input logic [16:0] x, input logic [16:0] y);
    longint unsigned full;
    full = longint'(x) * longint'(y) + 32768;
    return 17'(full >> 16);
  endfunction

  // RNE(fa/65536 x a + fb/65536 x b) with the specification's special rules
  function automatic logic [15:0] dot2(input logic [16:0] fa, input logic [15:0] a,
                                       input logic [16:0] fb, input logic [15:0] b);
    bit inf_a;
    bit inf_b;
    longint signed term_a;
    longint signed term_b;
    longint signed total;
    inf_a = is_inf(a) && fa != 0;
    inf_b = is_inf(b) && fb != 0;
    if (is_nan(a) || is_nan(b) || (is_inf(a) && fa == 0) || (is_inf(b) && fb == 0)) begin
      return 16'h7E00;
    end
    if (inf_a && inf_b && a[15] != b[15]) begin
      return 16'h7E00;
    end
    if (inf_a) begin
      return a;
    end
    if (inf_b) begin
      return b;
    end
    term_a = longint'(fa) * longint'(units24(a));
    term_b = longint'(fb) * longint'(units24(b));
    total  = (a[15] ? -term_a : term_a) + (b[15] ? -term_b : term_b);
    return rne_fp16(total < 0, total < 0 ? -total : total, 1);
  endfunction

  // Interesting FP16 operands
  function automatic logic [15:0] random_fp16();
    logic [15:0] value;
    value = 16'($urandom());
    case ($urandom_range(
        0, 15
    ))
      0: value = {value[15], 15'h0000};
      1: value = {value[15], 5'h00, value[9:0]};
      2: value = {value[15], 15'h7BFF};
      3: value = {value[15], 15'h7C00};
      4: value = {value[15], 5'h1F, 10'(value[9:0] | 10'h1)};
      5: value = {value[15], 15'h3C00};
      6: value = {value[15], 5'h01, value[9:0]};
      7: value = {value[15], 5'(value[14:10] % 5 + 26), value[9:0]};
      default: ;
    endcase
    return value;
  endfunction

  function automatic logic [16:0] random_factor();
    case ($urandom_range(
        0, 9
    ))
      0: return 17'h00000;
      1: return 17'h10000;
      2: return 17'h08000;
      3: return 17'h0FFFF;
      4: return 17'($urandom_range(0, 3));
      default: return 17'($urandom_range(0, 65536));
    endcase
  endfunction

endpackage
