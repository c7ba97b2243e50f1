// One curve copy for a LUT lane: even and odd entries in separate RAMs, four
// entries to a word, and the end entry in a register. A write carries a group
// of eight consecutive entries, so a copy fills at eight entries per clock.
module afl_lut_bank
  import afl_color_pkg::*;
#(
    parameter int unsigned  INTERVALS = 512,
    localparam int unsigned Words     = INTERVALS / 8,
    localparam int unsigned WordAddrW = $clog2(Words),
    localparam int unsigned GroupW    = $clog2(Words + 1)
) (
    input  logic                             clk,
    input  logic                             wr_en,
    input  logic [GroupW-1:0]                wr_group,
    input  logic [7:0][ENTRY_W-1:0]          wr_entries,
    input  logic                             rd_en,
    input  logic [WordAddrW-1:0]             even_addr,
    input  logic [WordAddrW-1:0]             odd_addr,
    output logic [3:0][ENTRY_W-1:0]          even_word,
    output logic [3:0][ENTRY_W-1:0]          odd_word,
    output logic [ENTRY_W-1:0]               end_entry
);

  logic last_group;
  logic [3:0][ENTRY_W-1:0] even_data;
  logic [3:0][ENTRY_W-1:0] odd_data;

  assign last_group = wr_group == GroupW'(Words);

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      even_data[k] = wr_entries[2*k];
      odd_data[k]  = wr_entries[2*k+1];
    end
  end

  afl_ram_1r1w #(
      .WIDTH(4 * ENTRY_W),
      .DEPTH(Words)
  ) u_even (
      .clk    (clk),
      .wr_en  (wr_en && !last_group),
      .wr_addr(WordAddrW'(wr_group)),
      .wr_data(even_data),
      .rd_en  (rd_en),
      .rd_addr(even_addr),
      .rd_data(even_word)
  );

  afl_ram_1r1w #(
      .WIDTH(4 * ENTRY_W),
      .DEPTH(Words)
  ) u_odd (
      .clk    (clk),
      .wr_en  (wr_en && !last_group),
      .wr_addr(WordAddrW'(wr_group)),
      .wr_data(odd_data),
      .rd_en  (rd_en),
      .rd_addr(odd_addr),
      .rd_data(odd_word)
  );

  always_ff @(posedge clk) begin
    if (wr_en && last_group) begin
      end_entry <= wr_entries[0];
    end
  end

endmodule
