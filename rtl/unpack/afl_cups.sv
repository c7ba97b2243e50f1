// Chroma upsampler stage, in bypass for single-plane formats
module afl_cups
  import afl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         enable,
    input logic         in_valid,
    input afl_fp_comp_t in,

    output logic         out_valid,
    output afl_fp_comp_t out
);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (enable) begin
      out_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      out <= in;
    end
  end

endmodule
