// Checker bind for the unpack and chroma upsampler
bind afl_unpack_cups afl_unpack_cups_chk u_afl_unpack_cups_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (fp_in_valid),
    .in_ready (fp_in_ready),
    .in_data  (fp_in_data),
    .out_valid(comp_out_valid),
    .out_ready(comp_out_ready),
    .out_data (comp_out_data)
);
