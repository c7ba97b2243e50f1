// AXI4 write channels between the block and the memory model
`timescale 1ps/1ps
interface afl_axi_wr_vif
  import afl_tb_params_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  // AW
  logic awvalid;
  logic awready = 1'b0;
  logic [AFL_WID_W-1:0] awid;
  logic [AFL_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;

  // W
  logic wvalid;
  logic wready = 1'b0;
  logic [AFL_DW-1:0] wdata;
  logic [AFL_DW_BYTES-1:0] wstrb;
  logic wlast;

  // B
  logic bvalid = 1'b0;
  logic bready;
  logic [AFL_WID_W-1:0] bid = '0;
  logic [1:0] bresp = '0;

  modport memory (
    input clk,
    input rst_n,
    input awvalid,
    output awready,
    input awid,
    input awaddr,
    input awlen,
    input awsize,
    input awburst,
    input awcache,
    input awprot,
    input wvalid,
    output wready,
    input wdata,
    input wstrb,
    input wlast,
    output bvalid,
    input bready,
    output bid,
    output bresp
  );

  modport monitor (
    input clk,
    input rst_n,
    input awvalid,
    input awready,
    input awid,
    input awaddr,
    input awlen,
    input awsize,
    input awburst,
    input awcache,
    input awprot,
    input wvalid,
    input wready,
    input wdata,
    input wstrb,
    input wlast,
    input bvalid,
    input bready,
    input bid,
    input bresp
  );

endinterface
