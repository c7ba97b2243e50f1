// Color number formats, curve headers and LUT lane settings
package afl_color_pkg;

  // Component domains
  localparam int unsigned CODE_W = 20;  // source and output codes, 65535 means 1.0
  localparam int unsigned P_W = 28;  // PQ-domain values, 2^24 means 1.0
  localparam int unsigned ENTRY_W = 16;
  localparam int unsigned SEGMENTS = 16;
  localparam int unsigned LNS_W = 3;
  localparam int unsigned BASE_W = 11;

  localparam logic [31:0] FP32_QNAN = 32'h7FC0_0000;
  localparam logic [31:0] FP32_POS_INF = 32'h7F80_0000;
  localparam logic [31:0] FP32_MAX16 = 32'h477F_E000;  // 65504
  localparam logic [31:0] FP32_MIN16 = 32'hC77F_E000;  // -65504

  // Curve lookups
  typedef enum logic [1:0] {
    LUT_ADDR_CODE16 = 2'd0,
    LUT_ADDR_CODE24 = 2'd1,
    LUT_ADDR_LIGHT  = 2'd2
  } afl_lut_addr_e;

  typedef enum logic [1:0] {
    LUT_RESULT_P    = 2'd0,
    LUT_RESULT_CODE = 2'd1,
    LUT_RESULT_FP32 = 2'd2
  } afl_lut_result_e;

  // Segment sizes of one channel and the first entry of each segment
  typedef struct packed {
    logic [SEGMENTS-1:0][LNS_W-1:0]  lns;
    logic [SEGMENTS-1:0][BASE_W-1:0] base;
  } afl_curve_hdr_t;

  // Per-lookup settings, constant for a pass
  typedef struct packed {
    logic        mirror;
    logic        interp;
    logic        direct;
    logic        direct_round;
    logic [10:0] last;          // last valid index
    logic [31:0] norm;          // U0.32, light addresses only
    logic        scaling;       // transfer selection 2: scale instead of the curve
    logic [15:0] scale;         // FP16 factor of the inverse PQ scaling
  } afl_lut_set_t;

  localparam int unsigned LUT_LATENCY = 19;
  localparam int unsigned MAT_FIXED_LATENCY = 6;
  localparam int unsigned MAT_FLOAT_LATENCY = 13;
  localparam int unsigned TONE_LATENCY = 50;

  // Header word of a curve to the header record, bases as running sums
  function automatic afl_curve_hdr_t curve_header(input logic [47:0] word);
    afl_curve_hdr_t header;
    logic [BASE_W:0] sum;
    sum = '0;
    for (int k = 0; k < SEGMENTS; k++) begin
      header.lns[k]  = word[LNS_W*k+:LNS_W];
      header.base[k] = sum[BASE_W-1:0];
      sum            = sum + ((BASE_W + 1)'(1) << word[LNS_W*k+:LNS_W]);
    end
    return header;
  endfunction

  // Last valid index from a valid-entry count, 0 meaning all
  function automatic logic [10:0] last_index(input logic [10:0] valid,
                                             input logic [10:0] intervals);
    if (valid == '0 || valid > intervals) begin
      return intervals;
    end
    return valid - 11'd1;
  endfunction

  // FP16 special-value handling on FP16 and FP32 results
  function automatic logic [15:0] fp16_handle(input logic [15:0] value, input logic [1:0] mode);
    logic special;
    special = value[14:10] == '1;
    if (mode == 2'd1 && special) begin
      return '0;
    end else if (mode == 2'd2 && special) begin
      if (value[9:0] != '0) begin
        return '0;
      end
      return value[15] ? 16'hFBFF : 16'h7BFF;
    end
    return value;
  endfunction

  function automatic logic [31:0] fp32_handle(input logic [31:0] value, input logic [1:0] mode);
    logic special;
    special = value[30:23] == '1;
    if (mode == 2'd1 && special) begin
      return '0;
    end else if (mode == 2'd2 && special) begin
      if (value[22:0] != '0) begin
        return '0;
      end
      return value[31] ? FP32_MIN16 : FP32_MAX16;
    end
    return value;
  endfunction

  // Noise threshold T 2^-13 as an FP16 magnitude, T a 6-bit count of 2^-13
  function automatic logic [14:0] noise_threshold_fp16(input logic [5:0] t);
    logic [14:0] pattern;
    pattern = '0;
    for (int p = 0; p < 6; p++) begin
      if (t[p]) begin
        pattern = {5'(p + 2), 10'((16'(t) << (10 - p)) & 16'h03FF)};
      end
    end
    return pattern;
  endfunction

  // FP16 widened to FP32 exactly
  function automatic logic [31:0] fp16_to_fp32(input logic [15:0] value);
    logic [4:0] exponent;
    logic [9:0] fraction;
    logic [3:0] shift;
    exponent = value[14:10];
    fraction = value[9:0];
    if (exponent == '1) begin
      return {value[15], 8'hFF, fraction, 13'd0};
    end
    if (exponent != '0) begin
      return {value[15], 8'(exponent) + 8'd112, fraction, 13'd0};
    end
    if (fraction == '0) begin
      return {value[15], 31'd0};
    end
    // Subnormal: normalize the fraction
    shift = 4'd0;
    for (int i = 9; i >= 0; i--) begin
      if (fraction[i] && shift == 4'd0) begin
        shift = 4'(10 - i);
      end
    end
    fraction = fraction << shift;
    return {value[15], 8'd113 - 8'(shift), fraction, 13'd0};
  endfunction

  // FP32 to FP16, round to nearest even. Magnitudes of 65520 and more give
  // an infinity, and a NaN keeps its sign and upper payload bits.
  function automatic logic [15:0] fp32_to_fp16(input logic [31:0] value);
    logic [7:0] exponent;
    logic [23:0] significand;
    logic [14:0] magnitude;
    logic [63:0] shifted;
    logic round_bit;
    logic sticky;
    exponent = value[30:23];
    significand = {exponent != '0, value[22:0]};
    if (exponent == '1) begin
      if (value[22:0] == '0) begin
        return {value[31], 15'h7C00};
      end
      return {value[31], 5'h1F, value[22] | (value[21:13] == '0), value[21:13]};
    end
    if (exponent >= 8'd143) begin
      return {value[31], 15'h7C00};
    end
    if (exponent >= 8'd113) begin
      round_bit = value[12];
      sticky = value[11:0] != '0;
      magnitude = {5'(exponent - 8'd112), value[22:13]};
    end else begin
      // Subnormal: units of 2^-24 with 40 fraction bits
      shifted = {significand, 40'd0} >> (8'd126 - exponent);
      round_bit = shifted[39];
      sticky = shifted[38:0] != '0;
      magnitude = 15'(shifted[63:40]);
    end
    magnitude = magnitude + 15'(round_bit && (sticky || magnitude[0]));
    return {value[31], magnitude};
  endfunction

endpackage
