// Line fills between the surface cache and the read DMA's miss tracker.
// The cache takes one fill beat every cycle, so fill data has no ready.
interface afl_fill_if (
    input logic clk
);
  import afl_pkg::*;

  logic           req_valid;
  logic           req_ready;
  afl_fill_req_t  req;

  logic           data_valid;
  afl_fill_data_t data;

  modport cache(input clk, req_ready, data_valid, data, output req_valid, req);
  modport dma(input clk, req_valid, req, output req_ready, data_valid, data);
endinterface
