// Read client of the read DMA. The client has room for the data of every
// request it issues, so responses have no ready.
interface afl_rd_client_if (
    input logic clk
);
  import afl_pkg::*;

  logic                req_valid;
  logic                req_ready;
  logic [  ADDR_W-1:0] req_addr;  // 32-byte aligned, burst never crosses 4 KB
  logic [         7:0] req_len;  // beats minus 1, at most 256 bytes
  logic [RD_TAG_W-1:0] req_tag;  // unique among the client's outstanding reads

  logic                resp_valid;
  logic [  AXI_DW-1:0] resp_data;
  logic [RD_TAG_W-1:0] resp_tag;
  logic                resp_last;
  logic                resp_err;

  modport client(
      input clk, req_ready, resp_valid, resp_data, resp_tag, resp_last, resp_err,
      output req_valid, req_addr, req_len, req_tag
  );
  modport dma(
      input clk, req_valid, req_addr, req_len, req_tag,
      output req_ready, resp_valid, resp_data, resp_tag, resp_last, resp_err
  );
endinterface
