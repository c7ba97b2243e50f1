// Checker bind for afl_wr_dma

bind afl_wr_dma afl_wr_dma_chk u_afl_wr_dma_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .awvalid(awvalid),
    .awready(awready),
    .awid   (awid),
    .awaddr (awaddr),
    .awlen  (awlen),
    .wvalid (wvalid),
    .wready (wready),
    .wdata  (wdata),
    .wstrb  (wstrb),
    .wlast  (wlast),
    .bvalid (bvalid),
    .bready (bready),
    .bid    (bid)
);
