// Segmented LUT lane stage
module afl_in_color_lut #(
    parameter int unsigned SIDE_W = 8
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   en,
    // The LUT lane is not built yet, so every item takes the
    // bypass path through the stage's final number of registers.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                   enable,
    input  afl_pkg::afl_table_e                    table_id,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                   in_valid,
    input  logic                [      SIDE_W-1:0] in_side,
    input  afl_pkg::afl_pixel_t [afl_pkg::PPC-1:0] in_pixel,
    output logic                                   out_valid,
    output logic                [      SIDE_W-1:0] out_side,
    output afl_pkg::afl_pixel_t [afl_pkg::PPC-1:0] out_pixel
);
  import afl_pkg::*;

  localparam int unsigned Latency = 6;
  localparam int unsigned PixelWidth = $bits(afl_pixel_t) * PPC;

  // Bypass
  afl_in_color_delay #(
      .WIDTH  (SIDE_W + PixelWidth),
      .LATENCY(Latency)
  ) u_bypass (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (en),
      .in_valid (in_valid),
      .in_data  ({in_side, in_pixel}),
      .out_valid(out_valid),
      .out_data ({out_side, out_pixel})
  );

endmodule
