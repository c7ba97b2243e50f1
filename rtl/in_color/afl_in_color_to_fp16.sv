// Conversion of fixed-point component codes to FP16, RNE(code / 65535)
module afl_in_color_to_fp16 #(
    parameter int unsigned SIDE_W = 8
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   en,
    input  logic                                   fp16_source,
    input  logic                                   in_valid,
    input  logic                [      SIDE_W-1:0] in_side,
    input  afl_pkg::afl_pixel_t [afl_pkg::PPC-1:0] in_pixel,
    output logic                                   out_valid,
    output logic                [      SIDE_W-1:0] out_side,
    output afl_pkg::afl_pixel_t [afl_pkg::PPC-1:0] out_pixel
);
  import afl_pkg::*;
  import afl_fp16_pkg::FROM_U16_LATENCY;

  localparam int unsigned Components = 4;
  localparam int unsigned PixelWidth = $bits(afl_pixel_t) * PPC;

  // FP16 sources pass unchanged
  logic passed_fp16;
  afl_pixel_t [PPC-1:0] passed_pixel;
  afl_pixel_t [PPC-1:0] converted;

  afl_in_color_delay #(
      .WIDTH  (SIDE_W + 1 + PixelWidth),
      .LATENCY(FROM_U16_LATENCY)
  ) u_bypass (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (en),
      .in_valid (in_valid),
      .in_data  ({in_side, fp16_source, in_pixel}),
      .out_valid(out_valid),
      .out_data ({out_side, passed_fp16, passed_pixel})
  );

  for (genvar i = 0; i < PPC; i++) begin : g_pixel
    for (genvar c = 0; c < Components; c++) begin : g_component
      afl_fp16_from_u16 u_convert (
          .clk  (clk),
          .en   (en),
          .code (in_pixel[i][c]),
          .value(converted[i][c])
      );
    end
  end

  assign out_pixel = passed_fp16 ? passed_pixel : converted;

endmodule
