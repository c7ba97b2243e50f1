// Build constants shared by the testbench interfaces and classes
`timescale 1ps/1ps
package afl_tb_params_pkg;

  // Bus widths per build
`ifdef AFL_BUILD_SMALL
  localparam int unsigned AFL_DW = 128;
`else
  localparam int unsigned AFL_DW = 256;
`endif
  localparam int unsigned AFL_DW_BYTES = AFL_DW / 8;
  localparam int unsigned AFL_AXI_SIZE = $clog2(AFL_DW_BYTES);
  localparam int unsigned AFL_ADDR_W = 40;
  localparam int unsigned AFL_RID_W = 9;
  localparam int unsigned AFL_WID_W = 4;
  localparam int unsigned AFL_APB_ADDR_W = 12;
  localparam int unsigned AFL_MAX_BURST_BYTES = 256;

  // Core clock
  localparam int unsigned AFL_CLK_PERIOD_PS = 1666;

  // AXI encodings
  localparam bit [1:0] AFL_BURST_INCR = 2'b01;
  localparam bit [1:0] AFL_RESP_OKAY = 2'b00;
  localparam bit [1:0] AFL_RESP_EXOKAY = 2'b01;
  localparam bit [1:0] AFL_RESP_SLVERR = 2'b10;
  localparam bit [1:0] AFL_RESP_DECERR = 2'b11;

  typedef bit [AFL_ADDR_W-1:0] afl_addr_t;
  typedef bit [AFL_DW-1:0] afl_data_t;
  typedef bit [AFL_DW_BYTES-1:0] afl_strb_t;
  typedef bit [7:0] afl_byte_map_t[afl_addr_t];
  typedef bit afl_addr_set_t[afl_addr_t];

endpackage
