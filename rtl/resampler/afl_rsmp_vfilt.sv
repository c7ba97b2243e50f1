// Vertical filter stage. A quad whose plan reads the strip buffer takes its
// rows from there, and any other quad keeps the horizontal result. Only the
// 1-tap filter is built so far. The quad record is rebuilt here.
module afl_rsmp_vfilt
  import afl_pkg::*;
  import afl_src_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                        enable,
    input logic                                        in_valid,
    input logic                                        in_nofetch,
    input afl_src_dest_t                               in_dest,
    input logic                                        in_strip_read,
    input logic          [STRIP_ROW_W-1:0]             in_strip_first,
    input afl_pixel_t    [        PPC-1:0]             in_pixel,
    input afl_pixel_t    [ STRIP_ROWS-1:0][   PPC-1:0] strip,
    // Coefficients feed the multi-tap filters, which are not built yet
    /* verilator lint_off UNUSEDSIGNAL */
    input logic          [  COEF_TAPS-1:0][COEF_W-1:0] coef,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic          out_valid,
    output afl_quad_pix_t out
);

  localparam int unsigned Rows = 2 ** STRIP_ROW_W;

  afl_pixel_t [PPC-1:0] pixel;
  afl_pixel_t [Rows-1:0][PPC-1:0] rows;

  // Row numbers past the strip read as zero
  assign rows = $bits(rows)'(strip);

  // Row select
  always_comb begin
    if (in_nofetch) begin
      pixel = '0;
    end else if (in_strip_read) begin
      pixel = rows[in_strip_first];
    end else begin
      pixel = in_pixel;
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
      out.pixel <= pixel;
      out.quad  <= dest_unpack(in_dest);
    end
  end

endmodule
