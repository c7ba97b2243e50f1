// A job curve (PQ, inverse PQ or OETF): one copy per lane and channel, all
// written together from the table bus, and the three channel headers.
module afl_lut_table
  import afl_pkg::*;
  import afl_color_pkg::*;
#(
    parameter afl_table_e   TABLE     = TABLE_FITP,
    parameter int unsigned  LANES     = 4,
    parameter int unsigned  INTERVALS = 512,
    localparam int unsigned WordAddrW = $clog2(INTERVALS / 8)
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
           afl_tbl_wr_if.sink                                 tbl,
    output afl_curve_hdr_t [2:0]                              header,
    input  logic                                              rd_en,
    input  logic           [LANES-1:0][2:0][WordAddrW-1:0]     even_addr,
    input  logic           [LANES-1:0][2:0][WordAddrW-1:0]     odd_addr,
    output logic           [LANES-1:0][2:0][3:0][ENTRY_W-1:0]  even_word,
    output logic           [LANES-1:0][2:0][3:0][ENTRY_W-1:0]  odd_word,
    output logic           [LANES-1:0][2:0][ENTRY_W-1:0]       end_entry
);

  localparam int unsigned GroupW = $clog2(INTERVALS / 8 + 1);

  logic group_valid;
  // The job curves have no slot.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SLOT_W-1:0] group_slot;
  logic [SLOT_W-1:0] header_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [GroupW-1:0] group_index;
  logic [7:0][47:0] group_entries;
  logic header_valid;
  logic [1:0] header_channel;
  afl_curve_hdr_t captured;

  afl_lut_capture #(
      .TABLE    (TABLE),
      .INTERVALS(INTERVALS)
  ) u_capture (
      .clk           (clk),
      .rst_n         (rst_n),
      .tbl           (tbl),
      .group_valid   (group_valid),
      .group_slot    (group_slot),
      .group_index   (group_index),
      .group_entries (group_entries),
      .header_valid  (header_valid),
      .header_slot   (header_slot),
      .header_channel(header_channel),
      .header        (captured)
  );

  always_ff @(posedge clk) begin
    if (header_valid) begin
      header[header_channel] <= captured;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    for (genvar c = 0; c < 3; c++) begin : g_channel
      logic [7:0][ENTRY_W-1:0] entries;

      always_comb begin
        for (int k = 0; k < 8; k++) begin
          entries[k] = group_entries[k][ENTRY_W*c+:ENTRY_W];
        end
      end

      afl_lut_bank #(
          .INTERVALS(INTERVALS)
      ) u_bank (
          .clk       (clk),
          .wr_en     (group_valid),
          .wr_group  (group_index),
          .wr_entries(entries),
          .rd_en     (rd_en),
          .even_addr (even_addr[lane][c]),
          .odd_addr  (odd_addr[lane][c]),
          .even_word (even_word[lane][c]),
          .odd_word  (odd_word[lane][c]),
          .end_entry (end_entry[lane][c])
      );
    end
  end

endmodule
