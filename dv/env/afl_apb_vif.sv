// APB4 port between the testbench driver and the block
`timescale 1ps/1ps
interface afl_apb_vif
  import afl_tb_params_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  logic [AFL_APB_ADDR_W-1:0] paddr = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  modport manager (
    input clk,
    input rst_n,
    output paddr,
    output psel,
    output penable,
    output pwrite,
    output pwdata,
    output pstrb,
    output pprot,
    input prdata,
    input pready,
    input pslverr
  );

  modport monitor (
    input clk,
    input rst_n,
    input paddr,
    input psel,
    input penable,
    input pwrite,
    input pwdata,
    input pstrb,
    input pprot,
    input prdata,
    input pready,
    input pslverr
  );

endinterface
