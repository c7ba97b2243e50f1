// Horizontal filter stage. Each lane takes its taps from the footprint row and
// column that the plan names. Only the 1-tap filter is built so far, and the
// longer lengths take their first tap.
module afl_rsmp_hfilt
  import afl_pkg::*;
  import afl_src_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                         enable,
    input logic                         in_valid,
    input logic                         in_nofetch,
    input afl_src_rec_t                 in_rec,
    input afl_pixel_t   [FP_PIXELS-1:0] in_pixel,

    output logic                   out_valid,
    output logic                   out_nofetch,
    output afl_src_rec_t           out_rec,
    output afl_pixel_t   [PPC-1:0] out_pixel
);

  localparam int unsigned Slots = 2 ** (FP_ROW_W + FP_COL_W);

  afl_pixel_t [  PPC-1:0] tap;
  afl_pixel_t [Slots-1:0] window;

  // Rows past the footprint read as zero
  assign window = $bits(window)'(in_pixel);

  // Tap select
  always_comb begin
    for (int lane = 0; lane < PPC; lane++) begin
      logic [FP_ROW_W+FP_COL_W-1:0] index;
      index = {in_rec.plan.row[lane], in_rec.plan.col[lane]};
      tap[lane] = window[index];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (enable) begin
      out_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      out_nofetch <= in_nofetch;
      out_rec <= in_rec;
      out_pixel <= tap;
    end
  end

endmodule
