// Scaler coefficient store. Table rows arrive as 64-bit words (row x 4 + word),
// each row holding ten S10 coefficients sign-extended to 16 bits in its first
// 20 bytes. We keep only the ten low bits of each, in three RAMs by word, so
// words can arrive in any order. Rows 0..31 are horizontal phases, 32..63 vertical.
module afl_rsmp_coef
  import afl_pkg::*;
  import afl_src_pkg::*;
(
    input logic              clk,
          afl_tbl_wr_if.sink tbl,

    input  logic                                     rd_en,
    input  logic [$clog2(NUM_SLOTS)-1:0]             rd_slot,
    input  logic [$clog2(COEF_ROWS)-1:0]             rd_row,
    output logic [        COEF_TAPS-1:0][COEF_W-1:0] rd_coef
);

  localparam int unsigned SlotW = $clog2(NUM_SLOTS);
  localparam int unsigned RowW = $clog2(COEF_ROWS);
  localparam int unsigned Depth = NUM_SLOTS * COEF_ROWS;
  localparam int unsigned AddrW = SlotW + RowW;
  localparam int unsigned WordsUsed = 3;
  localparam int unsigned TapsPerWord = TABLE_DATA_W / 16;
  localparam int unsigned LastWordTaps = COEF_TAPS - 2 * TapsPerWord;
  localparam int unsigned IndexW = RowW + 2;

  // Write decode
  logic write;
  logic [1:0] word;
  logic [AddrW-1:0] wr_addr;
  logic [TapsPerWord-1:0][COEF_W-1:0] wr_coef;

  assign word = tbl.index[1:0];
  assign write = tbl.valid && tbl.table_id == TABLE_SCALER && !tbl.header
      && tbl.index[TABLE_INDEX_W-1:IndexW] == '0 && 32'(word) < WordsUsed
      && 32'(tbl.slot) < NUM_SLOTS;
  assign wr_addr = {tbl.slot[SlotW-1:0], tbl.index[IndexW-1:2]};

  always_comb begin
    for (int tap = 0; tap < TapsPerWord; tap++) begin
      wr_coef[tap] = tbl.data[16*tap+:COEF_W];
    end
  end

  // Coefficient RAMs
  logic [AddrW-1:0] rd_addr;
  logic [2*TapsPerWord-1:0][COEF_W-1:0] rd_low;
  logic [LastWordTaps-1:0][COEF_W-1:0] rd_high;

  assign rd_addr = {rd_slot, rd_row};

  afl_ram_1r1w #(
      .WIDTH(TapsPerWord * COEF_W),
      .DEPTH(Depth)
  ) u_word0 (
      .clk    (clk),
      .wr_en  (write && word == 2'd0),
      .wr_addr(wr_addr),
      .wr_data(wr_coef),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_low[TapsPerWord-1:0])
  );

  afl_ram_1r1w #(
      .WIDTH(TapsPerWord * COEF_W),
      .DEPTH(Depth)
  ) u_word1 (
      .clk    (clk),
      .wr_en  (write && word == 2'd1),
      .wr_addr(wr_addr),
      .wr_data(wr_coef),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_low[2*TapsPerWord-1:TapsPerWord])
  );

  afl_ram_1r1w #(
      .WIDTH(LastWordTaps * COEF_W),
      .DEPTH(Depth)
  ) u_word2 (
      .clk    (clk),
      .wr_en  (write && word == 2'd2),
      .wr_addr(wr_addr),
      .wr_data(wr_coef[LastWordTaps-1:0]),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_high)
  );

  assign rd_coef = {rd_high, rd_low};

endmodule
