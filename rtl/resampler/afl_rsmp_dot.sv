// Exact sum of coefficient times aligned tap over one row of taps. Each
// product is formed as two partial products, one for each half of the
// coefficient, so that no stage holds a whole multiplier. The partial products
// are reduced to two rows by carry-save adders, which have no carry chain,
// and the last add is split in halves over two stages with the low
// half's carry registered between them. All arithmetic is modulo 2^SUM_W, as
// a tree of two-input adds would be.
module afl_rsmp_dot
  import afl_pkg::*;
  import afl_src_pkg::*;
  import afl_rsmp_pkg::*;
#(
    parameter int unsigned TAPS = BLOCK
) (
    input logic clk,
    input logic enable,

    input logic                  fp16,
    input logic      [EXP_W-1:0] exponent,
    input afl_comp_t [ TAPS-1:0] tap,
    input coef_t     [ TAPS-1:0] coef,

    output sum_t sum
);

  // The latency stays that of a tree of two-input adds, 2 + Levels clocks
  localparam int unsigned Levels = $clog2(TAPS);
  localparam int unsigned PadStages = Levels - 3;
  localparam int unsigned LowW = SUM_W / 2 + 1;
  localparam int unsigned HighW = SUM_W - LowW;
  localparam int unsigned CoefLowW = TAP_COEF_W / 2;
  localparam int unsigned CoefHighW = TAP_COEF_W - CoefLowW;
  localparam int unsigned Rows = 2 * TAPS;

  function automatic int unsigned saved_rows(input int unsigned rows);
    return 2 * (rows / 3) + rows % 3;
  endfunction

  function automatic int unsigned save_levels(input int unsigned rows);
    int unsigned count;
    int unsigned levels;
    count  = rows;
    levels = 0;
    while (count > 2) begin
      count  = saved_rows(count);
      levels = levels + 1;
    end
    return levels;
  endfunction

  function automatic int unsigned rows_at(input int unsigned rows, input int unsigned level);
    int unsigned count;
    count = rows;
    for (int unsigned step = 0; step < level; step++) begin
      count = saved_rows(count);
    end
    return count;
  endfunction

  localparam int unsigned SaveLevels = save_levels(Rows);

  if (TAPS < 5) begin : g_taps_check
    $error("afl_rsmp_dot needs at least five taps to keep its latency");
  end

  // Align
  code_t [TAPS-1:0] aligned_q;
  // Dots of one lane's components (and of every lane of a strip quad) get
  // equal coefficients, and synthesis would join their registers into one
  // that drives all their products. keep holds one copy per dot.
  (* keep *)coef_t [TAPS-1:0] coef_q;

  always_ff @(posedge clk) begin
    if (enable) begin
      for (int k = 0; k < TAPS; k++) begin
        aligned_q[k] <= coef[k] == '0 ? '0 : tap_align(tap[k], exponent, fp16);
      end
      coef_q <= coef;
    end
  end

  // Partial products: the low half of the coefficient unsigned, the high
  // half signed and weighted by 2^CoefLowW
  sum_t product_q[Rows];

  always_ff @(posedge clk) begin
    if (enable) begin
      for (int k = 0; k < TAPS; k++) begin
        logic signed [CoefLowW:0] coef_low;
        logic signed [CoefHighW-1:0] coef_high;
        coef_low = {1'b0, coef_q[k][CoefLowW-1:0]};
        coef_high = coef_q[k][TAP_COEF_W-1:CoefLowW];
        product_q[2*k] <= sum_t'(aligned_q[k]) * sum_t'(coef_low);
        product_q[2*k+1] <= (sum_t'(aligned_q[k]) * sum_t'(coef_high)) <<< CoefLowW;
      end
    end
  end

  // Carry-save reduction to two rows
  for (genvar level = 0; level < SaveLevels; level++) begin : g_save
    localparam int unsigned Inputs = rows_at(Rows, level);
    localparam int unsigned Groups = Inputs / 3;
    localparam int unsigned Outputs = saved_rows(Inputs);
    sum_t operand[ Inputs];
    sum_t result [Outputs];

    if (level == 0) begin : g_products
      assign operand = product_q;
    end else begin : g_rows
      assign operand = g_save[level-1].result;
    end

    for (genvar group = 0; group < Groups; group++) begin : g_group
      sum_t first;
      sum_t second;
      sum_t third;
      assign first = operand[3*group];
      assign second = operand[3*group+1];
      assign third = operand[3*group+2];
      assign result[2*group] = first ^ second ^ third;
      assign result[2*group+1] = ((first & second) | (first & third) | (second & third)) << 1;
    end

    for (genvar k = 2 * Groups; k < Outputs; k++) begin : g_pass
      assign result[k] = operand[k+Groups];
    end
  end

  sum_t save_q;
  sum_t carry_q;

  always_ff @(posedge clk) begin
    if (enable) begin
      save_q  <= g_save[SaveLevels-1].result[0];
      carry_q <= g_save[SaveLevels-1].result[1];
    end
  end

  // Low half and its carry
  logic [LowW:0] low_q;
  logic [HighW-1:0] save_high_q;
  logic [HighW-1:0] carry_high_q;

  always_ff @(posedge clk) begin
    if (enable) begin
      low_q <= (LowW + 1)'(save_q[LowW-1:0]) + (LowW + 1)'(carry_q[LowW-1:0]);
      save_high_q <= save_q[SUM_W-1:LowW];
      carry_high_q <= carry_q[SUM_W-1:LowW];
    end
  end

  // High half
  sum_t total_q;

  always_ff @(posedge clk) begin
    if (enable) begin
      total_q <= {save_high_q + carry_high_q + HighW'(low_q[LowW]), low_q[LowW-1:0]};
    end
  end

  if (PadStages == 0) begin : g_no_pad
    assign sum = total_q;
  end else begin : g_pad
    afl_delay #(
        .WIDTH(SUM_W),
        .DEPTH(PadStages)
    ) u_pad (
        .clk     (clk),
        .enable  (enable),
        .in_data (total_q),
        .out_data(sum)
    );
  end

endmodule
