// Checker bind for the resampler
bind afl_resampler afl_resampler_chk u_afl_resampler_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (comp_in_valid),
    .in_ready (comp_in_ready),
    .in_data  (comp_in_data),
    .out_valid(quad_out_valid),
    .out_ready(quad_out_ready),
    .out_data (quad_out_data)
);
