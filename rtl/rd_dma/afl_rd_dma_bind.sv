// Checker bind for afl_rd_dma

bind afl_rd_dma afl_rd_dma_chk u_afl_rd_dma_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .arvalid        (arvalid),
    .arready        (arready),
    .arid           (arid),
    .araddr         (araddr),
    .arlen          (arlen),
    .rvalid         (rvalid),
    .rready         (rready),
    .rid            (rid),
    .rlast          (rlast),
    .fill_req_valid (fill.req_valid),
    .fill_req_ready (fill.req_ready),
    .fill_data_valid(fill.data_valid),
    .fill_line_done (fill.data.line_done),
    .fill_half      (fill.data.half),
    .fill_set       (fill.data.set),
    .fill_way       (fill.data.way),
    .fill_word      (fill.data.word),
    .pair_push      (u_tracker.pair_push),
    .pair_ready     (u_tracker.pair_ready)
);
