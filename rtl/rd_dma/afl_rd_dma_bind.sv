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
    .fill_line_done (fill.data.line_done)
);
