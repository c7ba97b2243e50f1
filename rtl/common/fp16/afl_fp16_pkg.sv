// FP16 constants and the latencies of the FP16 building blocks
package afl_fp16_pkg;

  localparam int unsigned FP16_EXP_W = 5;
  localparam int unsigned FP16_MAN_W = 10;
  localparam int unsigned FACTOR_W = 17;  // U1.16, 0 to 65536

  localparam logic [15:0] FP16_ZERO = 16'h0000;
  localparam logic [15:0] FP16_ONE = 16'h3C00;
  localparam logic [15:0] FP16_QNAN = 16'h7E00;
  localparam logic [15:0] FP16_POS_INF = 16'h7C00;
  localparam logic [15:0] FP16_NEG_INF = 16'hFC00;
  localparam logic [FACTOR_W-1:0] FACTOR_ONE = 17'h10000;

  // Clock enables between input and output
  localparam int unsigned FROM_U16_LATENCY = 2;
  localparam int unsigned FROM_U1P16_LATENCY = 2;
  localparam int unsigned TO_U1P16_LATENCY = 1;
  localparam int unsigned U1P16_MUL_LATENCY = 2;
  localparam int unsigned DOT2_LATENCY = 6;

  // Special values from the magnitude bits, FP32 as well because an FP32
  // result is recorded as its FP16 kind
  function automatic logic fp16_is_nan(input logic [14:0] magnitude);
    return magnitude[14:10] == '1 && magnitude[9:0] != '0;
  endfunction

  function automatic logic fp16_is_inf(input logic [14:0] magnitude);
    return magnitude[14:10] == '1 && magnitude[9:0] == '0;
  endfunction

  function automatic logic fp32_is_nan(input logic [30:0] magnitude);
    return magnitude[30:23] == '1 && magnitude[22:0] != '0;
  endfunction

  function automatic logic fp32_is_inf(input logic [30:0] magnitude);
    return magnitude[30:23] == '1 && magnitude[22:0] == '0;
  endfunction

endpackage
