// Checker bind for the output color path
bind afl_out_color afl_out_color_chk u_afl_out_color_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .out_cfg     (out_cfg),
    .tap_on      (tap_on),
    .drain_valid (drain_valid),
    .drain_ready (drain_ready),
    .drain_data  (drain_data),
    .seg_valid   (seg_valid),
    .seg_ready   (seg_ready),
    .seg_data    (seg_data),
    .tap_valid   (tap_valid),
    .tap_ready   (tap_ready),
    .tap_data    (tap_data),
    .tile_drained(tile_drained)
);

bind afl_out_chroma afl_out_chroma_chk u_afl_out_chroma_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .en         (en),
    .sub_x      (sub_x),
    .in_valid   (in_valid),
    .in_lanes   (in_lanes),
    .second_odd (second_odd),
    .store_read (store_read),
    .store_write(store_write),
    .read_entry (in_row_quad),
    .write_entry(row_quad_q),
    .pair_valid (horizontal_valid)
);
