// Strip buffer: twelve rows of horizontally filtered quads across one tile,
// one RAM per row so the vertical filter reads every row in one cycle. Quads
// are aligned to PPC in composition x, so a tile row spans one quad more
// than TILE_W / PPC when the tile origin is not aligned.
module afl_rsmp_strip
  import afl_pkg::*;
  import afl_src_pkg::*;
(
    input logic clk,

    input logic                          wr_en,
    input logic       [ STRIP_ROW_W-1:0] wr_row,
    input logic       [STRIP_ADDR_W-1:0] wr_addr,
    input afl_pixel_t [         PPC-1:0] wr_data,

    input  logic                                   rd_en,
    input  logic       [STRIP_ADDR_W-1:0]          rd_addr,
    output afl_pixel_t [  STRIP_ROWS-1:0][PPC-1:0] rd_data
);

  for (genvar row = 0; row < STRIP_ROWS; row++) begin : g_row
    afl_ram_1r1w #(
        .WIDTH($bits(afl_pixel_t) * PPC),
        .DEPTH(STRIP_QUADS)
    ) u_ram (
        .clk    (clk),
        .wr_en  (wr_en && wr_row == STRIP_ROW_W'(row)),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data[row])
    );
  end

endmodule
