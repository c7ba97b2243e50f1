// Filter of one component of one lane over its 5x5 tap block. Separable
// filters sum each row with its own exponent and round it to a 20-bit word,
// then sum the row results the same way down the column. The convolution
// aligns all 25 taps to one exponent, adds the exact row sums, scales by the
// adjust factor and rounds once, with edge enhancement around the center.
module afl_rsmp_block
  import afl_pkg::*;
  import afl_src_pkg::*;
  import afl_rsmp_pkg::*;
(
    input logic clk,
    input logic enable,

    input afl_comp_t [BLOCK-1:0][BLOCK-1:0] tap,
    input coef_t     [BLOCK-1:0][BLOCK-1:0] coef_h,
    // Vertical coefficients come nine clocks after the taps, delayed once per
    // lane outside because every component of a lane shares them
    input coef_t     [BLOCK-1:0]            coef_v_late,

    input logic                fp16,
    input logic                conv,
    input logic                one_x,
    input logic                one_y,
    input logic                bypass,
    input logic [ BLOCK_W-1:0] near_row,
    input logic [ BLOCK_W-1:0] near_col,
    input logic [ADJUST_W-1:0] adjust,
    input logic [         3:0] log2_sum,
    input logic                edge_enhance,
    input logic [THRESH_W-1:0] thresh_low,
    input logic [THRESH_W-1:0] thresh_high,
    input logic                clamp_unit,

    output afl_comp_t result
);

  localparam int unsigned Center = BLOCK / 2;
  localparam int unsigned ThreshCompareW = 64;

  typedef struct packed {
    logic                fp16;
    logic                conv;
    logic                one_x;
    logic                one_y;
    logic                bypass;
    logic [ADJUST_W-1:0] adjust;
    logic [3:0]          log2_sum;
    logic                edge_enhance;
    logic [THRESH_W-1:0] thresh_low;
    logic [THRESH_W-1:0] thresh_high;
    logic                clamp_unit;
  } control_t;

  // Stage 0: inputs
  afl_comp_t [BLOCK-1:0][BLOCK-1:0] tap_0;
  coef_t [BLOCK-1:0][BLOCK-1:0] coef_h_0;
  control_t control_0;
  afl_comp_t near_0;

  afl_comp_t near;

  always_comb begin
    near = '0;
    for (int row = 0; row < BLOCK; row++) begin
      for (int col = 0; col < BLOCK; col++) begin
        if (near_row == BLOCK_W'(row) && near_col == BLOCK_W'(col)) begin
          near = tap[row][col];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      tap_0 <= tap;
      coef_h_0 <= coef_h;
      near_0 <= near;
      control_0.fp16 <= fp16;
      control_0.conv <= conv;
      control_0.one_x <= one_x;
      control_0.one_y <= one_y;
      control_0.bypass <= bypass;
      control_0.adjust <= adjust;
      control_0.log2_sum <= log2_sum;
      control_0.edge_enhance <= edge_enhance;
      control_0.thresh_low <= thresh_low;
      control_0.thresh_high <= thresh_high;
      control_0.clamp_unit <= clamp_unit;
    end
  end

  // Stage 1: exponents and specials per row and over the block
  tap_class_t [BLOCK-1:0] row_class_1;
  tap_class_t block_class_1;
  afl_comp_t [BLOCK-1:0][BLOCK-1:0] tap_1;
  coef_t [BLOCK-1:0][BLOCK-1:0] coef_h_1;
  control_t control_1;

  // Five classes merged as a tree, three compares deep
  function automatic tap_class_t merge_five(input tap_class_t [BLOCK-1:0] part);
    return class_merge(class_merge(class_merge(part[0], part[1]), class_merge(part[2], part[3])),
                       part[4]);
  endfunction

  always_ff @(posedge clk) begin
    if (enable) begin
      tap_class_t [BLOCK-1:0] row_class;
      tap_class_t center_class;
      tap_class_t block_class;
      for (int row = 0; row < BLOCK; row++) begin
        tap_class_t [BLOCK-1:0] col_class;
        for (int col = 0; col < BLOCK; col++) begin
          col_class[col] = tap_class(tap_0[row][col], coef_h_0[row][col], control_0.fp16);
        end
        row_class[row] = merge_five(col_class);
      end
      // The enhanced center takes part even when its own coefficient is zero
      center_class = tap_class(
        tap_0[Center][Center],
        control_0.edge_enhance ? coef_t'(1) : coef_h_0[Center][Center],
        control_0.fp16
      );
      block_class = class_merge(merge_five(row_class), center_class);
      row_class_1 <= row_class;
      block_class_1 <= block_class;
      tap_1 <= tap_0;
      coef_h_1 <= coef_h_0;
      control_1 <= control_0;
    end
  end

  // Stages 2 to 6: exact row sums
  sum_t [BLOCK-1:0] row_sum_6;

  for (genvar row = 0; row < BLOCK; row++) begin : g_row
    afl_rsmp_dot #(
        .TAPS(BLOCK)
    ) u_dot (
        .clk     (clk),
        .enable  (enable),
        .fp16    (control_1.fp16),
        .exponent(control_1.conv ? block_class_1.exponent : row_class_1[row].exponent),
        .tap     (tap_1[row]),
        .coef    (coef_h_1[row]),
        .sum     (row_sum_6[row])
    );
  end

  // Side data to stage 6
  localparam int unsigned Side6W = $bits(
      control_t
  ) + BLOCK * $bits(
      tap_class_t
  ) + $bits(
      tap_class_t
  ) + SRC_COMP_W + BLOCK * SRC_COMP_W + $bits(
      code_t
  );

  control_t control_6;
  tap_class_t [BLOCK-1:0] row_class_6;
  tap_class_t block_class_6;
  afl_comp_t center_6;
  afl_comp_t [BLOCK-1:0] first_col_6;
  code_t center_aligned_6;
  code_t center_aligned_2;
  afl_comp_t [BLOCK-1:0] first_col_1;

  always_comb begin
    for (int row = 0; row < BLOCK; row++) begin
      first_col_1[row] = tap_1[row][0];
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      center_aligned_2 <= tap_align(tap_1[Center][Center], block_class_1.exponent, control_1.fp16);
    end
  end

  afl_delay #(
      .WIDTH(Side6W - $bits(code_t)),
      .DEPTH(5)
  ) u_side_6 (
      .clk     (clk),
      .enable  (enable),
      .in_data ({control_1, row_class_1, block_class_1, tap_1[Center][Center], first_col_1}),
      .out_data({control_6, row_class_6, block_class_6, center_6, first_col_6})
  );

  afl_delay #(
      .WIDTH($bits(code_t)),
      .DEPTH(4)
  ) u_center_6 (
      .clk     (clk),
      .enable  (enable),
      .in_data (center_aligned_2),
      .out_data(center_aligned_6)
  );

  // Separable: stages 7 and 8 round the rows
  afl_comp_t [BLOCK-1:0] row_result_8;

  for (genvar row = 0; row < BLOCK; row++) begin : g_row_round
    afl_rsmp_round u_round (
        .clk    (clk),
        .enable (enable),
        .fp16   (control_6.fp16),
        .value  (wide_t'(row_sum_6[row])),
        .shift  (5'(SEP_SHIFT)),
        .scale  (scale_t'(row_class_6[row].exponent) - scale_t'(SEP_SCALE_BIAS)),
        .special(row_class_6[row].special),
        .result (row_result_8[row])
    );
  end

  control_t control_8;
  afl_comp_t [BLOCK-1:0] first_col_8;

  afl_delay #(
      .WIDTH($bits(control_t) + BLOCK * SRC_COMP_W),
      .DEPTH(2)
  ) u_side_8 (
      .clk     (clk),
      .enable  (enable),
      .in_data ({control_6, first_col_6}),
      .out_data({control_8, first_col_8})
  );

  // A 1-tap horizontal filter passes its tap unchanged
  afl_comp_t [BLOCK-1:0] horizontal_8;

  always_comb begin
    for (int row = 0; row < BLOCK; row++) begin
      horizontal_8[row] = control_8.one_x ? first_col_8[row] : row_result_8[row];
    end
  end

  // Stage 9: column class
  coef_t [BLOCK-1:0] coef_v_8;
  afl_comp_t [BLOCK-1:0] column_tap_8;
  tap_class_t column_class_9;
  afl_comp_t [BLOCK-1:0] column_tap_9;
  // Only the FP16 flag and the adjust factor are read from here on
  /* verilator lint_off UNUSEDSIGNAL */
  control_t control_9;
  /* verilator lint_on UNUSEDSIGNAL */
  coef_t [BLOCK-1:0] coef_v_9;

  assign coef_v_8 = coef_v_late;
  assign column_tap_8 = horizontal_8;

  always_ff @(posedge clk) begin
    if (enable) begin
      tap_class_t column_class;
      column_class = '0;
      for (int row = 0; row < BLOCK; row++) begin
        column_class =
            class_merge(column_class, tap_class(column_tap_8[row], coef_v_8[row], control_8.fp16));
      end
      column_class_9 <= column_class;
      column_tap_9 <= column_tap_8;
      control_9 <= control_8;
      coef_v_9 <= coef_v_8;
    end
  end

  // Stages 10 to 14: column sum, 15 and 16: rounding, 17: held to meet the
  // convolution
  sum_t column_sum_14;
  tap_class_t column_class_14;
  logic fp16_14;
  afl_comp_t column_result_16;
  afl_comp_t column_result_17;

  afl_rsmp_dot #(
      .TAPS(BLOCK)
  ) u_column_dot (
      .clk     (clk),
      .enable  (enable),
      .fp16    (control_9.fp16),
      .exponent(column_class_9.exponent),
      .tap     (column_tap_9),
      .coef    (coef_v_9),
      .sum     (column_sum_14)
  );

  afl_delay #(
      .WIDTH($bits(tap_class_t) + 1),
      .DEPTH(5)
  ) u_column_side (
      .clk     (clk),
      .enable  (enable),
      .in_data ({column_class_9, control_9.fp16}),
      .out_data({column_class_14, fp16_14})
  );

  afl_rsmp_round u_column_round (
      .clk    (clk),
      .enable (enable),
      .fp16   (fp16_14),
      .value  (wide_t'(column_sum_14)),
      .shift  (5'(SEP_SHIFT)),
      .scale  (scale_t'(column_class_14.exponent) - scale_t'(SEP_SCALE_BIAS)),
      .special(column_class_14.special),
      .result (column_result_16)
  );

  always_ff @(posedge clk) begin
    if (enable) begin
      column_result_17 <= column_result_16;
    end
  end

  // A 1-tap vertical filter passes the row result unchanged
  afl_comp_t first_row_17;

  afl_delay #(
      .WIDTH(SRC_COMP_W),
      .DEPTH(9)
  ) u_first_row (
      .clk     (clk),
      .enable  (enable),
      .in_data (horizontal_8[0]),
      .out_data(first_row_17)
  );

  // Convolution: stage 7 reduces the row sums to two words, stages 8 and 9
  // add them in halves
  localparam int unsigned ConvLowW = CONV_SUM_W / 2;
  localparam int unsigned ConvHighW = CONV_SUM_W - ConvLowW;

  typedef logic signed [CONV_SUM_W-1:0] conv_sum_t;

  function automatic conv_sum_t save_sum(input conv_sum_t first, input conv_sum_t second,
                                         input conv_sum_t third);
    return first ^ second ^ third;
  endfunction

  function automatic conv_sum_t save_carry(input conv_sum_t first, input conv_sum_t second,
                                           input conv_sum_t third);
    return ((first & second) | (first & third) | (second & third)) << 1;
  endfunction

  conv_sum_t save_7;
  conv_sum_t carry_7;

  always_ff @(posedge clk) begin
    if (enable) begin
      conv_sum_t [BLOCK-1:0] row_wide;
      conv_sum_t first_save;
      conv_sum_t first_carry;
      conv_sum_t second_save;
      conv_sum_t second_carry;
      for (int row = 0; row < BLOCK; row++) begin
        row_wide[row] = CONV_SUM_W'(row_sum_6[row]);
      end
      first_save   = save_sum(row_wide[0], row_wide[1], row_wide[2]);
      first_carry  = save_carry(row_wide[0], row_wide[1], row_wide[2]);
      second_save  = save_sum(first_save, first_carry, row_wide[3]);
      second_carry = save_carry(first_save, first_carry, row_wide[3]);
      save_7  <= save_sum(second_save, second_carry, row_wide[4]);
      carry_7 <= save_carry(second_save, second_carry, row_wide[4]);
    end
  end

  logic [ConvLowW:0] low_8;
  logic [ConvHighW-1:0] save_high_8;
  logic [ConvHighW-1:0] carry_high_8;
  conv_sum_t block_sum_9;

  always_ff @(posedge clk) begin
    if (enable) begin
      low_8 <= (ConvLowW + 1)'(save_7[ConvLowW-1:0]) + (ConvLowW + 1)'(carry_7[ConvLowW-1:0]);
      save_high_8 <= save_7[CONV_SUM_W-1:ConvLowW];
      carry_high_8 <= carry_7[CONV_SUM_W-1:ConvLowW];
      block_sum_9 <= {
        save_high_8 + carry_high_8 + ConvHighW'(low_8[ConvLowW]), low_8[ConvLowW-1:0]
      };
    end
  end

  // Stage 10: adjust factor as two registered partial products, 11: their sum
  localparam int unsigned PartLowW = ConvLowW + ADJUST_W;
  localparam int unsigned PartHighW = ConvHighW + ADJUST_W;

  logic [PartLowW-1:0] part_low;
  logic [PartHighW-1:0] part_high;
  logic [PartLowW-1:0] part_low_10;
  logic signed [PartHighW-1:0] part_high_10;
  logic signed [GAIN_W-1:0] gain_11;

  afl_mul #(
      .A_WIDTH (ConvLowW),
      .B_WIDTH (ADJUST_W),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b0)
  ) u_gain_low (
      .a      (block_sum_9[ConvLowW-1:0]),
      .b      (control_9.adjust),
      .product(part_low)
  );

  afl_mul #(
      .A_WIDTH (ConvHighW),
      .B_WIDTH (ADJUST_W),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b0)
  ) u_gain_high (
      .a      (block_sum_9[CONV_SUM_W-1:ConvLowW]),
      .b      (control_9.adjust),
      .product(part_high)
  );

  always_ff @(posedge clk) begin
    if (enable) begin
      part_low_10 <= part_low;
      part_high_10 <= part_high;
      gain_11 <= (GAIN_W'(part_high_10) <<< ConvLowW) + GAIN_W'({1'b0, part_low_10});
    end
  end

  control_t control_11;
  tap_class_t block_class_11;
  code_t center_aligned_11;
  afl_comp_t center_11;

  afl_delay #(
      .WIDTH($bits(control_t) + $bits(tap_class_t) + $bits(code_t) + SRC_COMP_W),
      .DEPTH(5)
  ) u_side_11 (
      .clk     (clk),
      .enable  (enable),
      .in_data ({control_6, block_class_6, center_aligned_6, center_6}),
      .out_data({control_11, block_class_11, center_aligned_11, center_11})
  );

  // Stage 12: FP16 coring and limit in the finer units
  logic signed [ThreshCompareW-1:0] gain_wide_11;
  logic [ThreshCompareW-1:0] gain_magnitude_11;
  logic [ThreshCompareW-1:0] low_11;
  logic [ThreshCompareW-1:0] high_11;
  logic [6:0] thresh_shift_11;
  // The limited gain never needs the top bits of the compare width
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [ThreshCompareW-1:0] delta_12;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [GAIN_W-1:0] gain_12;
  control_t control_12;
  tap_class_t block_class_12;
  code_t center_aligned_12;
  afl_comp_t center_12;

  assign gain_wide_11 = ThreshCompareW'(gain_11) <<< FINE_BITS;
  assign gain_magnitude_11 = gain_11 < 0 ? ThreshCompareW'(-gain_wide_11) : ThreshCompareW'(gain_wide_11);
  assign thresh_shift_11 = 7'(FINE_THRESH_BIAS) + 7'(control_11.log2_sum)
      - 7'(block_class_11.exponent);
  assign low_11 = ThreshCompareW'(control_11.thresh_low) << thresh_shift_11;
  assign high_11 = ThreshCompareW'(control_11.thresh_high) << thresh_shift_11;

  always_ff @(posedge clk) begin
    if (enable) begin
      if (gain_magnitude_11 < low_11) begin
        delta_12 <= '0;
      end else if (control_11.thresh_high != '0 && gain_magnitude_11 > high_11) begin
        delta_12 <= gain_11 < 0 ? -$signed(high_11) : $signed(high_11);
      end else begin
        delta_12 <= gain_wide_11;
      end
      gain_12 <= gain_11;
      control_12 <= control_11;
      block_class_12 <= block_class_11;
      center_aligned_12 <= center_aligned_11;
      center_12 <= center_11;
    end
  end

  // Stage 13: value to round
  wide_t conv_value_13;
  logic fine_13;
  control_t control_13;
  tap_class_t block_class_13;
  afl_comp_t center_13;

  always_ff @(posedge clk) begin
    if (enable) begin
      fine_13 <= control_12.fp16 && control_12.edge_enhance;
      if (control_12.fp16 && control_12.edge_enhance) begin
        conv_value_13 <= (wide_t'(center_aligned_12) <<< (5'(FINE_CENTER_SHIFT)
                                                          + 5'(control_12.log2_sum)))
            + wide_t'(delta_12);
      end else begin
        conv_value_13 <= wide_t'(gain_12);
      end
      control_13 <= control_12;
      block_class_13 <= block_class_12;
      center_13 <= center_12;
    end
  end

  // Stages 14 and 15: rounding
  afl_comp_t conv_result_15;
  control_t  control_15;
  afl_comp_t center_15;

  afl_rsmp_round u_conv_round (
      .clk(clk),
      .enable(enable),
      .fp16(control_13.fp16),
      .value(conv_value_13),
      .shift(5'(SEP_SHIFT) + 5'(control_13.log2_sum)),
      .scale(scale_t'(block_class_13.exponent) - scale_t'(SEP_SCALE_BIAS)
             - scale_t'(control_13.log2_sum) - (fine_13 ? scale_t'(FINE_BITS) : scale_t'(0))),
      .special(block_class_13.special),
      .result(conv_result_15)
  );

  afl_delay #(
      .WIDTH($bits(control_t) + SRC_COMP_W),
      .DEPTH(2)
  ) u_side_15 (
      .clk     (clk),
      .enable  (enable),
      .in_data ({control_13, center_13}),
      .out_data({control_15, center_15})
  );

  // Stages 16 and 17: fixed-point coring, limit and sum with the center
  code_t gain_code_15;
  logic [SRC_COMP_W-1:0] gain_magnitude_15;
  logic [SRC_COMP_W-1:0] low_code_15;
  logic [SRC_COMP_W-1:0] high_code_15;
  code_t delta_16;
  afl_comp_t conv_result_16;
  afl_comp_t center_16;
  control_t control_16;
  afl_comp_t conv_result_17;
  // The last stage reads only the mode and clamp bits
  /* verilator lint_off UNUSEDSIGNAL */
  control_t control_17;
  /* verilator lint_on UNUSEDSIGNAL */

  assign gain_code_15 = code_t'(conv_result_15);
  assign gain_magnitude_15 = gain_code_15 < 0 ? SRC_COMP_W'(-gain_code_15) : SRC_COMP_W'(gain_code_15);
  assign low_code_15 = SRC_COMP_W'(control_15.thresh_low) << 4;
  assign high_code_15 = SRC_COMP_W'(control_15.thresh_high) << 4;

  always_ff @(posedge clk) begin
    if (enable) begin
      if (gain_magnitude_15 < low_code_15) begin
        delta_16 <= '0;
      end else if (control_15.thresh_high != '0 && gain_magnitude_15 > high_code_15) begin
        delta_16 <= gain_code_15 < 0 ? -code_t'(high_code_15) : code_t'(high_code_15);
      end else begin
        delta_16 <= gain_code_15;
      end
      conv_result_16 <= conv_result_15;
      center_16 <= center_15;
      control_16 <= control_15;
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      if (!control_16.fp16 && control_16.edge_enhance) begin
        conv_result_17 <= afl_comp_t
            '(code_saturate((SRC_COMP_W + 1)'(code_t'(center_16)) + (SRC_COMP_W + 1)'(delta_16)));
      end else begin
        conv_result_17 <= conv_result_16;
      end
      control_17 <= control_16;
    end
  end

  // Bypass tap to stage 17
  afl_comp_t near_17;

  afl_delay #(
      .WIDTH(SRC_COMP_W),
      .DEPTH(17)
  ) u_near (
      .clk     (clk),
      .enable  (enable),
      .in_data (near_0),
      .out_data(near_17)
  );

  // Stage 18: mode select and clamp
  afl_comp_t chosen_17;
  code_t chosen_code_17;

  always_comb begin
    if (control_17.bypass) begin
      chosen_17 = near_17;
    end else if (control_17.conv) begin
      chosen_17 = conv_result_17;
    end else if (control_17.one_y) begin
      chosen_17 = first_row_17;
    end else begin
      chosen_17 = column_result_17;
    end
    chosen_code_17 = code_t'(chosen_17);
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      if (control_17.fp16) begin
        result <= chosen_17;
      end else if (chosen_code_17 < (control_17.clamp_unit ? code_t'(0) : CLAMP_WIDE_LOW)) begin
        result <= control_17.clamp_unit ? '0 : afl_comp_t'(CLAMP_WIDE_LOW);
      end else if (chosen_code_17 > (control_17.clamp_unit ? CLAMP_UNIT_HIGH : CLAMP_WIDE_HIGH)) begin
        result <= afl_comp_t'(control_17.clamp_unit ? CLAMP_UNIT_HIGH : CLAMP_WIDE_HIGH);
      end else begin
        result <= chosen_17;
      end
    end
  end

endmodule
