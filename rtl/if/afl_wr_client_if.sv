// Write client of the write DMA: segments in, fence completions out
interface afl_wr_client_if (
    input logic clk
);
  import afl_pkg::*;

  logic        seg_valid;
  logic        seg_ready;
  afl_wr_seg_t seg;
  logic        fence_done;  // all writes up to a fenced segment completed or dropped

  modport client(input clk, seg_ready, fence_done, output seg_valid, seg);
  modport dma(input clk, seg_valid, seg, output seg_ready, fence_done);
endinterface
