// Clock, reset, interrupt and the cycle count seen by the testbench
`timescale 1ps/1ps
interface afl_sys_vif (
  input logic clk
);

  logic rst_n = 1'b0;
  logic irq;
  longint unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  modport dut (
    input clk,
    input rst_n,
    output irq
  );

endinterface
