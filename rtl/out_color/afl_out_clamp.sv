// Per-component output clamp (OutGClampEn) at the output hub. Codes are
// clamped against the limits as U0.16 codes, FP16 values against the limits
// as FP16 for the FP16 output format, or else against the limits converted
// from codes. The conversions are of job constants and settle two clocks
// after the job starts, long before the first drained quad.
module afl_out_clamp
  import afl_pkg::*;
  import afl_out_pkg::*;
(
    input  logic         clk,
    input  logic         en,
    input  logic         enable,
    input  logic         fp16_out,
    input  logic         fixed,
    input  afl_clamp_t   limits,
    input  afl_out_rgb_t in_value,
    output afl_out_rgb_t out_value
);

  logic [2:0][15:0] low;
  logic [2:0][15:0] high;
  logic [2:0][15:0] low_converted;
  logic [2:0][15:0] high_converted;

  assign low  = {limits.b_min, limits.g_min, limits.r_min};
  assign high = {limits.b_max, limits.g_max, limits.r_max};

  for (genvar c = 0; c < 3; c++) begin : g_convert
    afl_fp16_from_u16 u_low (
        .clk  (clk),
        .en   (en),
        .code (low[c]),
        .value(low_converted[c])
    );

    afl_fp16_from_u16 u_high (
        .clk  (clk),
        .en   (en),
        .code (high[c]),
        .value(high_converted[c])
    );
  end

  // FP16 order as signed integers, -0 equal to +0
  function automatic logic signed [15:0] order(input logic [15:0] value);
    return value[15] ? -$signed({1'b0, value[14:0]}) : $signed({1'b0, value[14:0]});
  endfunction

  always_comb begin
    out_value = in_value;
    for (int lane = 0; lane < PPC; lane++) begin
      for (int c = 0; c < 3; c++) begin
        logic [15:0] value;
        logic [15:0] floor_limit;
        logic [15:0] ceiling_limit;
        value = in_value[lane][c];
        floor_limit = fp16_out ? low[c] : low_converted[c];
        ceiling_limit = fp16_out ? high[c] : high_converted[c];
        if (enable && fixed) begin
          value = value > high[c] ? high[c] : value;
          value = value < low[c] ? low[c] : value;
        end else if (enable && !afl_fp16_pkg::fp16_is_nan(value[14:0])) begin
          value = order(value) > order(ceiling_limit) ? ceiling_limit : value;
          value = order(value) < order(floor_limit) ? floor_limit : value;
        end
        out_value[lane][c] = value;
      end
    end
  end

endmodule
