// Checker bind for the input color pipeline
bind afl_in_color afl_in_color_chk u_afl_in_color_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .job_start     (cfg.job_start),
    .quad_in_valid (quad_in.valid),
    .quad_in_ready (quad_in.ready),
    .quad_in_data  (quad_in.data),
    .quad_out_valid(quad_out.valid),
    .quad_out_ready(quad_out.ready),
    .quad_out_data (quad_out.data),
    .warn_fitp_csc0(status.warn_fitp_csc0),
    .warn_bitp_csc1(status.warn_bitp_csc1)
);
