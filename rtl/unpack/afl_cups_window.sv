// Kept chroma windows. A window read fills one of two entries per component
// with five rows of widened chroma samples and the chroma box relative to the
// window; a semi-planar read fills U and V, a planar one only its own plane.
// The box is taken with the read, so the plan of the next luma footprint can
// use it at once, while the samples wait in a holding register until every
// older footprint has taken its taps. The read then costs the upsampler no
// clock of its own.
module afl_cups_window
  import afl_pkg::*;
  import afl_cups_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    // Only the format and the bit depth mode are read
    /* verilator lint_off UNUSEDSIGNAL */
    input afl_cups_slot_t slot,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic         accept,
    output logic         room,
    input  logic         commit,
    // The upsampler side fields belong to luma footprints
    /* verilator lint_off UNUSEDSIGNAL */
    input  afl_fp_data_t in,
    /* verilator lint_on UNUSEDSIGNAL */

    output afl_sample_t   [CUPS_ENTRIES-1:0][CUPS_WIN_ROWS-1:0][CUPS_WIN_COLS-1:0] u,
    output afl_sample_t   [CUPS_ENTRIES-1:0][CUPS_WIN_ROWS-1:0][CUPS_WIN_COLS-1:0] v,
    output afl_cups_win_t [CUPS_ENTRIES-1:0]                                       bounds
);

  localparam int unsigned RowBytes = FP_COLS * FP_PIXEL_BYTES;

  afl_cups_win_t window;

  assign window = afl_cups_win_t'(in.rec[$bits(afl_cups_win_t)-1:0]);

  // Held window read
  logic held_q;
  logic [FP_DATA_W-1:0] data_q;
  logic [PLANE_W-1:0] plane_q;
  logic entry_q;
  afl_cups_fmt_t fmt_q;
  logic replicate_q;
  logic write;

  assign room  = !held_q || commit;
  assign write = held_q && commit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= 1'b0;
    end else if (room) begin
      held_q <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept && room) begin
      data_q      <= in.data;
      plane_q     <= in.plane;
      entry_q     <= window.entry;
      fmt_q       <= slot.fmt;
      replicate_q <= slot.replicate;
    end
  end

  // Samples of one window row
  afl_sample_t [CUPS_WIN_ROWS-1:0][CUPS_WIN_COLS-1:0] first;
  afl_sample_t [CUPS_WIN_ROWS-1:0][CUPS_WIN_COLS-1:0] second;

  always_comb begin
    for (int row = 0; row < CUPS_WIN_ROWS; row++) begin
      logic [RowBytes-1:0][7:0] bytes;
      bytes = data_q[8*RowBytes*row+:8*RowBytes];
      for (int col = 0; col < CUPS_WIN_COLS; col++) begin
        afl_sample_t raw_first;
        afl_sample_t raw_second;
        if (fmt_q.planar && fmt_q.depth == DEPTH_8) begin
          // Four bytes per footprint column
          raw_first = {8'h00, bytes[FP_PIXEL_BYTES*(col/4)+col%4]};
        end else if (fmt_q.planar) begin
          raw_first = {bytes[2*col+1], bytes[2*col]};
        end else if (fmt_q.depth == DEPTH_8) begin
          raw_first = {8'h00, bytes[2*col]};
        end else begin
          raw_first = {bytes[(4*col+1)%RowBytes], bytes[(4*col)%RowBytes]};
        end
        if (fmt_q.depth == DEPTH_8) begin
          raw_second = {8'h00, bytes[2*col+1]};
        end else begin
          raw_second = {bytes[(4*col+3)%RowBytes], bytes[(4*col+2)%RowBytes]};
        end
        first[row][col]  = widen(raw_first, fmt_q, replicate_q);
        second[row][col] = widen(raw_second, fmt_q, replicate_q);
      end
    end
  end

  // Entries, written by window reads only
  always_ff @(posedge clk) begin
    if (accept && room) begin
      bounds[window.entry] <= window;
    end
  end

  always_ff @(posedge clk) begin
    if (write) begin
      if (!fmt_q.planar || plane_q == PLANE_W'(1)) begin
        u[entry_q] <= first;
      end
      if (!fmt_q.planar) begin
        v[entry_q] <= second;
      end else if (plane_q == PLANE_W'(2)) begin
        v[entry_q] <= first;
      end
    end
  end

endmodule
