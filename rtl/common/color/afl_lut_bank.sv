// One curve copy for LANES LUT lanes: entry i sits in RAM (i mod 8) at word
// i / 8, and the end entry in a register. Any two neighbours lie in different
// RAMs, so a lane reads both in one clock. Table loads write single entries
// in any order; working-set copies write all eight RAMs at once. The RAMs are
// flop arrays with a read port per lane, which costs far less than a copy
// per lane.
module afl_lut_bank
  import afl_color_pkg::*;
#(
    parameter  int unsigned INTERVALS = 512,
    parameter  int unsigned LANES     = 1,
    localparam int unsigned Words     = INTERVALS / 8,
    localparam int unsigned WordAddrW = $clog2(Words)
) (
    input  logic                                             clk,
    input  logic [          7:0]                             wr_mask,
    input  logic [WordAddrW-1:0]                             wr_addr,
    input  logic [          7:0][ENTRY_W-1:0]                wr_entries,
    input  logic                                             end_en,
    input  logic [  ENTRY_W-1:0]                             end_value,
    input  logic                                             rd_en,
    input  logic [    LANES-1:0][        7:0][WordAddrW-1:0] rd_addr,
    output logic [    LANES-1:0][        7:0][  ENTRY_W-1:0] rd_data,
    output logic [  ENTRY_W-1:0]                             end_entry
);

  for (genvar k = 0; k < 8; k++) begin : g_ram
    logic [LANES-1:0][WordAddrW-1:0] addr;
    logic [LANES-1:0][  ENTRY_W-1:0] data;

    for (genvar lane = 0; lane < LANES; lane++) begin : g_port
      assign addr[lane] = rd_addr[lane][k];
      assign rd_data[lane][k] = data[lane];
    end

    afl_ram_nr1w #(
        .WIDTH(ENTRY_W),
        .DEPTH(Words),
        .READS(LANES)
    ) u_ram (
        .clk    (clk),
        .wr_en  (wr_mask[k]),
        .wr_addr(wr_addr),
        .wr_data(wr_entries[k]),
        .rd_en  (rd_en),
        .rd_addr(addr),
        .rd_data(data)
    );
  end

  always_ff @(posedge clk) begin
    if (end_en) begin
      end_entry <= end_value;
    end
  end

endmodule
