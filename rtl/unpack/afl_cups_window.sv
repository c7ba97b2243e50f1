// Kept chroma windows. A window read fills one of two entries per component
// with five rows of widened chroma samples and the chroma box relative to the
// window; a semi-planar read fills U and V, a planar one only its own plane.
module afl_cups_window
  import afl_pkg::*;
  import afl_cups_pkg::*;
(
    input logic           clk,
    // Only the format and the bit depth mode are read
    /* verilator lint_off UNUSEDSIGNAL */
    input afl_cups_slot_t slot,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic         write,
    // The upsampler side fields belong to luma footprints
    /* verilator lint_off UNUSEDSIGNAL */
    input afl_fp_data_t in,
    /* verilator lint_on UNUSEDSIGNAL */

    output afl_sample_t   [CUPS_ENTRIES-1:0][CUPS_WIN_ROWS-1:0][CUPS_WIN_COLS-1:0] u,
    output afl_sample_t   [CUPS_ENTRIES-1:0][CUPS_WIN_ROWS-1:0][CUPS_WIN_COLS-1:0] v,
    output afl_cups_win_t [CUPS_ENTRIES-1:0]                                       bounds
);

  localparam int unsigned RowBytes = FP_COLS * FP_PIXEL_BYTES;

  afl_cups_fmt_t fmt;
  logic replicate;
  afl_cups_win_t window;

  assign fmt = slot.fmt;
  assign replicate = slot.replicate;
  assign window = afl_cups_win_t'(in.rec[$bits(afl_cups_win_t)-1:0]);

  // Samples of one window row
  afl_sample_t [CUPS_WIN_ROWS-1:0][CUPS_WIN_COLS-1:0] first;
  afl_sample_t [CUPS_WIN_ROWS-1:0][CUPS_WIN_COLS-1:0] second;

  always_comb begin
    for (int row = 0; row < CUPS_WIN_ROWS; row++) begin
      logic [RowBytes-1:0][7:0] bytes;
      bytes = in.data[8*RowBytes*row+:8*RowBytes];
      for (int col = 0; col < CUPS_WIN_COLS; col++) begin
        afl_sample_t raw_first;
        afl_sample_t raw_second;
        if (fmt.planar && fmt.depth == DEPTH_8) begin
          // Four bytes per footprint column
          raw_first = {8'h00, bytes[FP_PIXEL_BYTES*(col/4)+col%4]};
        end else if (fmt.planar) begin
          raw_first = {bytes[2*col+1], bytes[2*col]};
        end else if (fmt.depth == DEPTH_8) begin
          raw_first = {8'h00, bytes[2*col]};
        end else begin
          raw_first = {bytes[(4*col+1)%RowBytes], bytes[(4*col)%RowBytes]};
        end
        if (fmt.depth == DEPTH_8) begin
          raw_second = {8'h00, bytes[2*col+1]};
        end else begin
          raw_second = {bytes[(4*col+3)%RowBytes], bytes[(4*col+2)%RowBytes]};
        end
        first[row][col]  = widen(raw_first, fmt, replicate);
        second[row][col] = widen(raw_second, fmt, replicate);
      end
    end
  end

  // Entries, written by window reads only
  always_ff @(posedge clk) begin
    if (write) begin
      bounds[window.entry] <= window;
      if (!fmt.planar || in.plane == PLANE_W'(1)) begin
        u[window.entry] <= first;
      end
      if (!fmt.planar) begin
        v[window.entry] <= second;
      end else if (in.plane == PLANE_W'(2)) begin
        v[window.entry] <= first;
      end
    end
  end

endmodule
