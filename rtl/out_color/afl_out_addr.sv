// Byte address of every lane of a drained quad in the output surface.
// Transpose swaps the composition axes first, then the flips mirror within
// the output image. When the lanes run along an output row they form one run
// starting at the lowest address; otherwise each lane lands on its own row.
// The row offset oy x pitch is built from two 16x16 products. The chroma
// planes of a YUV output get the start of their run as well, at the chroma
// column of the quad's first pair and the chroma row.
module afl_out_addr
  import afl_pkg::*;
  import afl_out_pkg::*;
(
    input logic clk,
    input logic en,
    // Job settings
    input logic transpose,
    input logic flip_x,
    input logic flip_y,
    input afl_coord_t last_x,  // width minus 1
    input afl_coord_t last_y,  // height minus 1
    input logic sub_x,
    input logic sub_y,
    input logic [1:0] luma_bytes_log2,
    input logic [1:0] chroma_bytes_log2,
    input logic [PLANES-1:0][ADDR_W-1:0] base,
    input logic [PLANES-1:0][31:0] pitch,
    // Quad
    input afl_coord_t x,
    input afl_coord_t y,
    input logic column,
    output logic [PPC-1:0][ADDR_W-1:0] addr,
    output logic [PLANES-1:1][ADDR_W-1:0] chroma_addr,
    output logic [PLANES-1:0][WORD_ADDR_W-1:0] next_word,  // word after each run's first
    output logic run,  // lanes along one output row
    output logic reverse  // lane addresses fall
);

  localparam int unsigned XW = COORD_W + 1;
  localparam int unsigned LowW = ADDR_W / 2;
  localparam int unsigned HighW = ADDR_W - LowW;

  // Job constants. The lane steps are pitch x k, formed as a low and a high
  // partial product a clock apart.
  localparam int unsigned StepW = 32 + PPC_W;
  localparam int unsigned StepLowW = StepW / 2;
  localparam int unsigned StepHighW = StepW - StepLowW;

  logic [PPC-1:0][StepLowW+PPC_W-1:0] step_low_q;
  logic [PPC-1:0][StepHighW-1:0] step_high_q;
  logic [PPC-1:0][ADDR_W-1:0] lane_step_q;
  logic [XW-1:0] run_first_base_q;
  logic [XW-1:0] pair_first_base_q;

  always_ff @(posedge clk) begin
    for (int k = 0; k < PPC; k++) begin
      step_low_q[k] <= (StepLowW + PPC_W)'(pitch[0][StepLowW-1:0]) * (StepLowW + PPC_W)'(k);
      step_high_q[k] <= StepHighW'(pitch[0][31:StepLowW]) * StepHighW'(k);
      lane_step_q[k] <= ADDR_W'({
        step_high_q[k] + StepHighW'(step_low_q[k] >> StepLowW), step_low_q[k][StepLowW-1:0]
      });
    end
    run_first_base_q  <= {1'b0, last_x} - XW'(PPC - 1);
    pair_first_base_q <= {1'b0, last_x} - XW'(PPC - 2);
  end

  // Stage 1: output coordinates of lane 0
  afl_coord_t swapped_x;
  afl_coord_t swapped_y;
  afl_coord_t out_x;
  afl_coord_t out_y;
  logic lanes_along_x;
  logic falling;
  logic signed [XW-1:0] first_x;
  logic signed [XW-1:0] first_x_q;
  logic signed [XW-1:0] pair_x;
  logic signed [XW-1:0] pair_x_q;
  // Each plane's row products take their own copy of the row.
  (* keep *) afl_coord_t [PLANES-1:0] row_q;
  logic run_q1;
  logic reverse_q1;

  assign swapped_x = transpose ? y : x;
  assign swapped_y = transpose ? x : y;
  assign out_y = flip_y ? last_y - swapped_y : swapped_y;
  assign lanes_along_x = column == transpose;
  assign falling = lanes_along_x ? flip_x : flip_y;

  // A run that falls starts PPC - 1 columns before out_x, and its first
  // closed pair one column later. Both are taken from job constants, so only
  // one subtract follows the coordinate. A coordinate past last_x wraps in
  // out_x, which the flip of bit 16 restores.
  logic [XW-1:0] flipped_x;
  logic [XW-1:0] run_first_x;
  logic [XW-1:0] pair_first_x;
  logic wrapped;

  assign flipped_x = {1'b0, last_x} - {1'b0, swapped_x};
  assign wrapped = flipped_x[XW-1];
  assign out_x = flip_x ? flipped_x[COORD_W-1:0] : swapped_x;
  assign run_first_x = (run_first_base_q - {1'b0, swapped_x}) ^ {wrapped, (XW - 1)'(0)};
  assign pair_first_x = (pair_first_base_q - {1'b0, swapped_x}) ^ {wrapped, (XW - 1)'(0)};
  assign first_x = lanes_along_x && flip_x ? $signed(run_first_x) : $signed({1'b0, out_x});

  // Column of the first pair closed in a run: the run's first column, or the
  // one after it when the lanes run backwards
  assign pair_x = lanes_along_x && flip_x ? $signed(pair_first_x) : $signed({1'b0, out_x});

  always_ff @(posedge clk) begin
    if (en) begin
      first_x_q <= first_x;
      pair_x_q  <= pair_x;
      row_q[0]  <= out_y;
      for (int p = 1; p < PLANES; p++) begin
        row_q[p] <= sub_y ? out_y >> 1 : out_y;
      end
      run_q1 <= lanes_along_x;
      reverse_q1 <= falling;
    end
  end

  // Stage 2: row products and column bytes
  logic [PLANES-1:0][31:0] row_low_q;
  logic [PLANES-1:0][31:0] row_high_q;
  logic [PLANES-1:0][ADDR_W-1:0] column_bytes;
  logic [PLANES-1:0][LowW-1:0] column_low_q;
  logic [PLANES-1:0] column_carry_q;
  logic [PLANES-1:0][HighW-1:0] column_high_q;
  logic signed [XW-1:0] chroma_x;
  logic run_q2;
  logic reverse_q2;
  logic [PPC-1:0][ADDR_W-1:0] lane_term_q;
  logic lane_borrow_q;

  assign chroma_x = sub_x ? pair_x_q >>> 1 : first_x_q;

  always_comb begin
    column_bytes[0] = ADDR_W'(first_x_q) << luma_bytes_log2;
    for (int p = 1; p < PLANES; p++) begin
      column_bytes[p] = ADDR_W'(chroma_x) << chroma_bytes_log2;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      for (int p = 0; p < PLANES; p++) begin
        row_low_q[p] <= row_q[p] * pitch[p][15:0];
        row_high_q[p] <= row_q[p] * pitch[p][31:16];
        {column_carry_q[p], column_low_q[p]} <= (LowW + 1)'(base[p][LowW-1:0]) +
            (LowW + 1)'(column_bytes[p][LowW-1:0]);
        column_high_q[p] <= base[p][ADDR_W-1:LowW] + column_bytes[p][ADDR_W-1:LowW];
      end
      // Lane steps are subtracted as the complement plus one
      for (int k = 0; k < PPC; k++) begin
        lane_term_q[k] <= run_q1 ? '0 : reverse_q1 ? ~lane_step_q[k] : lane_step_q[k];
      end
      lane_borrow_q <= !run_q1 && reverse_q1;
      run_q2 <= run_q1;
      reverse_q2 <= reverse_q1;
    end
  end

  // Stage 3: low halves of the lane and chroma sums, high halves of their
  // terms. No address is added across all 40 bits in one clock, because a
  // 40-bit carry ripple with the terms around it does not fit the period.
  // Each address is the row offset (two products) plus the column base plus
  // the lane step. The low LowW bits of all terms are summed here and their
  // carry is registered, and the high bits are summed in stage 4.
  logic [PPC-1:0][LowW-1:0] lane_low_q;
  logic [PPC-1:0][1:0] lane_carry_q;
  logic [PPC-1:0][HighW-1:0] lane_high_q;
  logic [PLANES-1:1][LowW-1:0] chroma_low_q;
  logic [PLANES-1:1][1:0] chroma_carry_q;
  logic [PLANES-1:1][HighW-1:0] chroma_high_q;
  logic [PLANES-1:0][HighW-1:0] row_high_part_q;
  logic [PLANES-1:0][LowW-1:0] row_low_part;
  logic [PLANES-1:0][LowW-1:0] row_shifted_part;
  logic run_q3;
  logic reverse_q3;

  always_comb begin
    for (int p = 0; p < PLANES; p++) begin
      row_low_part[p] = row_low_q[p][LowW-1:0];
      row_shifted_part[p] = {row_high_q[p][LowW-17:0], 16'd0};
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      for (int k = 0; k < PPC; k++) begin
        logic [LowW+1:0] low;
        low = (LowW + 2)'(row_low_part[0]) + (LowW + 2)'(row_shifted_part[0]) +
            (LowW + 2)'(column_low_q[0]) + (LowW + 2)'(lane_term_q[k][LowW-1:0]) +
            (LowW + 2)'(lane_borrow_q);
        lane_low_q[k] <= low[LowW-1:0];
        lane_carry_q[k] <= low[LowW+1:LowW];
        lane_high_q[k]  <= column_high_q[0] + lane_term_q[k][ADDR_W-1:LowW] +
            HighW'(column_carry_q[0]);
      end
      for (int p = 1; p < PLANES; p++) begin
        logic [LowW+1:0] low;
        low = (LowW + 2)'(row_low_part[p]) + (LowW + 2)'(row_shifted_part[p]) +
            (LowW + 2)'(column_low_q[p]);
        chroma_low_q[p]   <= low[LowW-1:0];
        chroma_carry_q[p] <= low[LowW+1:LowW];
        chroma_high_q[p]  <= column_high_q[p] + HighW'(column_carry_q[p]);
      end
      for (int p = 0; p < PLANES; p++) begin
        row_high_part_q[p] <= HighW'(row_low_q[p] >> LowW) + HighW'(row_high_q[p] >> (LowW - 16));
      end
      run_q3 <= run_q2;
      reverse_q3 <= reverse_q2;
    end
  end

  // Stage 4: high halves with the low carries. The word after the first
  // word of each run is formed here as well, because an increment of the
  // whole word address in the packer would be a 35-bit carry chain.
  localparam int unsigned WordLowW = LowW - WORD_OFFSET_W;

  logic [PPC-1:0][ADDR_W-1:0] addr_q;
  logic [PLANES-1:1][ADDR_W-1:0] chroma_addr_q;
  logic [PLANES-1:0][WORD_ADDR_W-1:0] next_word_q;
  logic run_q4;
  logic reverse_q4;
  logic [PLANES-1:0][LowW-1:0] run_low;
  logic [PLANES-1:0][HighW-1:0] run_high;
  logic [PLANES-1:0][1:0] run_carry;

  always_comb begin
    run_low[0]   = lane_low_q[0];
    run_high[0]  = row_high_part_q[0] + lane_high_q[0];
    run_carry[0] = lane_carry_q[0];
    for (int p = 1; p < PLANES; p++) begin
      run_low[p]   = chroma_low_q[p];
      run_high[p]  = row_high_part_q[p] + chroma_high_q[p];
      run_carry[p] = chroma_carry_q[p];
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      for (int k = 0; k < PPC; k++) begin
        addr_q[k] <= {row_high_part_q[0] + lane_high_q[k] + HighW'(lane_carry_q[k]), lane_low_q[k]};
      end
      for (int p = 1; p < PLANES; p++) begin
        chroma_addr_q[p] <= {
          row_high_part_q[p] + chroma_high_q[p] + HighW'(chroma_carry_q[p]), chroma_low_q[p]
        };
      end
      for (int p = 0; p < PLANES; p++) begin
        logic [WordLowW:0] word_low;
        word_low = (WordLowW + 1)'(run_low[p][LowW-1:WORD_OFFSET_W]) + (WordLowW + 1)'(1);
        next_word_q[p] <= {
          run_high[p] + HighW'(run_carry[p]) + HighW'(word_low[WordLowW]), word_low[WordLowW-1:0]
        };
      end
      run_q4 <= run_q3;
      reverse_q4 <= reverse_q3;
    end
  end

  assign addr = addr_q;
  assign chroma_addr = chroma_addr_q;
  assign next_word = next_word_q;
  assign run = run_q4;
  assign reverse = reverse_q4;

endmodule
