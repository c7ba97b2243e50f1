// A job curve (PQ, inverse PQ or OETF): one copy per channel with a read port
// per lane, written from the table bus, and the three channel headers.
module afl_lut_table
  import afl_pkg::*;
  import afl_color_pkg::*;
#(
    parameter  afl_table_e  TABLE     = TABLE_FITP,
    parameter  int unsigned LANES     = 4,
    parameter  int unsigned INTERVALS = 512,
    localparam int unsigned WordAddrW = $clog2(INTERVALS / 8)
) (
    input  logic                                                           clk,
    input  logic                                                           rst_n,
           afl_tbl_wr_if.sink                                              tbl,
    output afl_curve_hdr_t    [      2:0]                                  header,
    input  logic                                                           rd_en,
    input  logic              [LANES-1:0][2:0][        7:0][WordAddrW-1:0] rd_addr,
    output logic              [LANES-1:0][2:0][        7:0][  ENTRY_W-1:0] rd_data,
    output logic              [LANES-1:0][2:0][ENTRY_W-1:0]                end_entry
);

  logic entry_valid;
  // The job curves have no slot.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SLOT_W-1:0] entry_slot;
  logic [SLOT_W-1:0] header_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TABLE_INDEX_W-1:0] entry_index;
  logic [47:0] entry_data;
  logic header_valid;
  logic [1:0] header_channel;
  afl_curve_hdr_t captured;
  logic at_end;
  logic [7:0] mask;

  afl_lut_capture #(
      .TABLE    (TABLE),
      .INTERVALS(INTERVALS)
  ) u_capture (
      .clk           (clk),
      .rst_n         (rst_n),
      .tbl           (tbl),
      .entry_valid   (entry_valid),
      .entry_slot    (entry_slot),
      .entry_index   (entry_index),
      .entry_data    (entry_data),
      .header_valid  (header_valid),
      .header_slot   (header_slot),
      .header_channel(header_channel),
      .header        (captured)
  );

  assign at_end = entry_index == TABLE_INDEX_W'(INTERVALS);
  assign mask   = entry_valid && !at_end ? 8'd1 << entry_index[2:0] : '0;

  always_ff @(posedge clk) begin
    if (header_valid) begin
      header[header_channel] <= captured;
    end
  end

  for (genvar c = 0; c < 3; c++) begin : g_channel
    logic [LANES-1:0][7:0][WordAddrW-1:0] addr;
    logic [LANES-1:0][7:0][ENTRY_W-1:0] data;
    logic [ENTRY_W-1:0] last;

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      assign addr[lane] = rd_addr[lane][c];
      assign rd_data[lane][c] = data[lane];
      assign end_entry[lane][c] = last;
    end

    afl_lut_bank #(
        .INTERVALS(INTERVALS),
        .LANES    (LANES)
    ) u_bank (
        .clk       (clk),
        .wr_mask   (mask),
        .wr_addr   (WordAddrW'(entry_index >> 3)),
        .wr_entries({8{entry_data[ENTRY_W*c+:ENTRY_W]}}),
        .end_en    (entry_valid && at_end),
        .end_value (entry_data[ENTRY_W*c+:ENTRY_W]),
        .rd_en     (rd_en),
        .rd_addr   (addr),
        .rd_data   (data),
        .end_entry (last)
    );
  end

endmodule
