// Unpack and chroma upsampler. Footprints from the surface cache are unpacked
// to 16-bit components, pass the chroma upsampler (in bypass for single-plane
// formats) and leave through a skid buffer. Items without data keep their
// place and record.
module afl_unpack_cups
  import afl_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          afl_cfg_if.unit      cfg,
          afl_stream_if.sink   fp_in,
          afl_stream_if.source comp_out,
          afl_status_if.unpack status
);

  // Stream ends, also seen by the bound checker
  logic fp_in_valid;
  logic fp_in_ready;
  afl_fp_data_t fp_in_data;
  logic comp_out_valid;
  logic comp_out_ready;
  afl_fp_comp_t comp_out_data;

  assign fp_in_valid = fp_in.valid;
  assign fp_in_data = fp_in.data;
  assign fp_in.ready = fp_in_ready;
  assign comp_out.valid = comp_out_valid;
  assign comp_out.data = comp_out_data;
  assign comp_out_ready = comp_out.ready;

  // Footprint input
  logic data_valid;
  afl_fp_data_t data;
  logic enable;

  afl_skid #(
      .WIDTH($bits(afl_fp_data_t))
  ) u_in_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fp_in_valid),
      .in_ready (fp_in_ready),
      .in_data  (fp_in_data),
      .out_valid(data_valid),
      .out_ready(enable),
      .out_data (data)
  );

  // Unpack
  logic unpacked_valid;
  afl_fp_comp_t unpacked;

  afl_unpack_fmt u_fmt (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .enable   (enable),
      .in_valid (data_valid),
      .in       (data),
      .out_valid(unpacked_valid),
      .out      (unpacked),
      .warn     (status.warn_unpack)
  );

  // Chroma upsampler
  logic comp_valid;
  afl_fp_comp_t comp;
  logic comp_ready;

  afl_cups u_cups (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (enable),
      .in_valid (unpacked_valid),
      .in       (unpacked),
      .out_valid(comp_valid),
      .out      (comp)
  );

  assign enable = !comp_valid || comp_ready;

  // Component output
  afl_skid #(
      .WIDTH($bits(afl_fp_comp_t))
  ) u_out_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (comp_valid),
      .in_ready (comp_ready),
      .in_data  (comp),
      .out_valid(comp_out_valid),
      .out_ready(comp_out_ready),
      .out_data (comp_out_data)
  );

endmodule
