// Coverage of same-address access on afl_ram_1r1w
module afl_ram_1r1w_chk #(
    parameter int unsigned DEPTH = 64
) (
    input logic                     clk,
    input logic                     wr_en,
    input logic [$clog2(DEPTH)-1:0] wr_addr,
    input logic                     rd_en,
    input logic [$clog2(DEPTH)-1:0] rd_addr
);

  // Reading the row being written returns undefined data. Callers must
  // avoid it, so it is only counted here.
  c_read_during_write :
  cover property (@(posedge clk) wr_en && rd_en && wr_addr == rd_addr);

endmodule
