// Checker bind for the strip path
bind afl_rsmp_strip_path afl_rsmp_strip_path_chk u_afl_rsmp_strip_path_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .coef_plan_valid (coef_plan_valid),
    .coef_plan       (coef_plan),
    .horiz_plan_ready(horiz_plan_ready),
    .special_room    (special_room),
    .special_valid   (special_valid),
    .beat_valid      (beat_valid)
);
