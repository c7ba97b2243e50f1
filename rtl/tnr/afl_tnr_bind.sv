// Checker bind for TNR
bind afl_tnr afl_tnr_chk u_afl_tnr_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .enable         (enable),
    .tap_valid      (tap_valid),
    .tap_ready      (tap_ready),
    .tap_data       (tap_data),
    .prev_req_valid (prev_req_valid),
    .alpha_req_valid(alpha_req_valid),
    .apron_req_valid(apron_req_valid),
    .tnr_seg_valid  (tnr_seg_valid),
    .alpha_seg_valid(alpha_seg_valid),
    .result_valid   (result_valid),
    .result         (result),
    .fifo_count     (fifo_count),
    .in_flight      (in_flight_q),
    .received_count (received_count),
    .walk_done      (walk_done),
    .open_count     (open_count_q)
);
