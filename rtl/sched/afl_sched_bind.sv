// Checker bind for the tile scheduler

bind afl_tile_sched afl_tile_sched_chk #(
    .CREDIT_W(CreditW)
) u_afl_tile_sched_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .pass_valid  (pass_out.valid),
    .pass_ready  (pass_out.ready),
    .pass        (pass_out.data),
    .emit        (emit),
    .pass_retired(status.pass_retired),
    .credits     (credits_q),
    .job_start   (cfg.job_start)
);
