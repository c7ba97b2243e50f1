// AXI4 read channels between the block and the memory model
`timescale 1ps/1ps
interface afl_axi_rd_vif
  import afl_tb_params_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  // AR
  logic arvalid;
  logic arready = 1'b0;
  logic [AFL_RID_W-1:0] arid;
  logic [AFL_ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;

  // R
  logic rvalid = 1'b0;
  logic rready;
  logic [AFL_RID_W-1:0] rid = '0;
  logic [AFL_DW-1:0] rdata = '0;
  logic [1:0] rresp = '0;
  logic rlast = 1'b0;

  modport memory (
    input clk,
    input rst_n,
    input arvalid,
    output arready,
    input arid,
    input araddr,
    input arlen,
    input arsize,
    input arburst,
    input arcache,
    input arprot,
    output rvalid,
    input rready,
    output rid,
    output rdata,
    output rresp,
    output rlast
  );

  modport monitor (
    input clk,
    input rst_n,
    input arvalid,
    input arready,
    input arid,
    input araddr,
    input arlen,
    input arsize,
    input arburst,
    input arcache,
    input arprot,
    input rvalid,
    input rready,
    input rid,
    input rdata,
    input rresp,
    input rlast
  );

endinterface
