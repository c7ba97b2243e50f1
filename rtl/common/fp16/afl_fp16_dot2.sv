// RNE_FP16(fa x a + fb x b) with U1.16 factors and FP16 operands
//
// Both products are formed exactly as integers in units of 2^-40, the
// smallest step of a factor times a subnormal, and added exactly, so the
// single rounding at the end is the only one. Each product leaves its first
// stage as a carry-save pair, whose add goes with the alignment shift. A 57-bit magnitude holds any
// sum because each product is below 2^56 in these units. Special operands
// are resolved on the side and override the result at the last stage.
module afl_fp16_dot2 (
    input  logic                              clk,
    input  logic                              en,
    input  logic [afl_fp16_pkg::FACTOR_W-1:0] fa,
    input  logic [                      15:0] a,
    input  logic [afl_fp16_pkg::FACTOR_W-1:0] fb,
    input  logic [                      15:0] b,
    output logic [                      15:0] y
);
  import afl_fp16_pkg::*;

  localparam int unsigned ProductWidth = 27;
  localparam int unsigned MagWidth = 57;
  localparam int unsigned LeadWidth = 6;
  localparam int unsigned MinNormalLead = 26;  // 2^-14 in units of 2^-40
  localparam int unsigned ExpBias = 25;  // exponent field = lead - 25

  typedef struct packed {
    logic is_nan;
    logic is_inf;
    logic sign;
  } special_t;

  // Operand decode
  logic [1:0][FP16_EXP_W-1:0] exponent;
  logic [1:0][FP16_MAN_W:0] significand;
  logic [1:0][FP16_EXP_W-1:0] shift;
  logic [1:0] operand_nan;
  logic [1:0] operand_inf;
  logic [1:0] factor_zero;
  logic [1:0][15:0] operand;
  logic [1:0][FACTOR_W-1:0] factor;
  special_t special;

  assign operand = {b, a};
  assign factor  = {fb, fa};

  for (genvar i = 0; i < 2; i++) begin : g_decode
    assign exponent[i] = operand[i][14:10];
    assign significand[i] = {exponent[i] != '0, operand[i][9:0]};
    assign shift[i] = exponent[i] == '0 ? '0 : exponent[i] - 5'd1;
    assign operand_nan[i] = exponent[i] == '1 && operand[i][9:0] != '0;
    assign operand_inf[i] = exponent[i] == '1 && operand[i][9:0] == '0;
    assign factor_zero[i] = factor[i] == '0;
  end

  // Specials: NaN operand, Inf x 0 or opposite infinite products give NaN
  always_comb begin
    logic [1:0] product_inf;
    logic [1:0] product_nan;
    product_inf = operand_inf & ~factor_zero;
    product_nan = operand_nan | (operand_inf & factor_zero);
    special.is_nan = product_nan != '0 || (product_inf == 2'b11 && a[15] != b[15]);
    special.is_inf = product_inf != '0;
    special.sign = product_inf[0] ? a[15] : b[15];
  end

  // Stage 1: products as carry-save pairs. The eleven partial products are
  // reduced by five levels of full adders, with the hidden bit's row, whose
  // decode comes last, joining at the third.
  function automatic logic [1:0][ProductWidth-1:0] compress(
      input logic [ProductWidth-1:0] first, input logic [ProductWidth-1:0] second,
      input logic [ProductWidth-1:0] third);
    logic [1:0][ProductWidth-1:0] result;
    result[0] = first ^ second ^ third;
    result[1] = ((first & second) | (first & third) | (second & third)) << 1;
    return result;
  endfunction

  function automatic logic [1:0][ProductWidth-1:0] product_pair(
      input logic [FACTOR_W-1:0] multiplicand, input logic [FP16_MAN_W:0] multiplier);
    logic [FP16_MAN_W:0][ProductWidth-1:0] row;
    logic [2:0][1:0][ProductWidth-1:0] level1;
    logic [1:0][1:0][ProductWidth-1:0] level2;
    logic [1:0][1:0][ProductWidth-1:0] level3;
    logic [1:0][ProductWidth-1:0] level4;
    for (int bit_index = 0; bit_index <= FP16_MAN_W; bit_index++) begin
      row[bit_index] = multiplier[bit_index] ? ProductWidth'(multiplicand) << bit_index : '0;
    end
    for (int k = 0; k < 3; k++) begin
      level1[k] = compress(row[3*k], row[3*k+1], row[3*k+2]);
    end
    level2[0] = compress(level1[0][0], level1[0][1], level1[1][0]);
    level2[1] = compress(level1[1][1], level1[2][0], level1[2][1]);
    level3[0] = compress(level2[0][0], level2[0][1], level2[1][0]);
    level3[1] = compress(level2[1][1], row[9], row[10]);
    level4 = compress(level3[0][0], level3[0][1], level3[1][0]);
    return compress(level4[0], level4[1], level3[1][1]);
  endfunction

  logic [1:0][1:0][ProductWidth-1:0] product_q;
  logic [1:0][FP16_EXP_W-1:0] shift_q;
  logic [1:0] sign_q;
  special_t special_1_q;

  always_ff @(posedge clk) begin
    if (en) begin
      for (int i = 0; i < 2; i++) begin
        product_q[i] <= product_pair(factor[i], significand[i]);
        shift_q[i] <= shift[i];
        sign_q[i] <= operand[i][15];
      end
      special_1_q <= special;
    end
  end

  // Stage 2: align to units of 2^-40
  logic [1:0][MagWidth-1:0] aligned_q;
  logic [1:0] aligned_sign_q;
  special_t special_2_q;

  always_ff @(posedge clk) begin
    if (en) begin
      for (int i = 0; i < 2; i++) begin
        aligned_q[i] <= MagWidth'(ProductWidth'(product_q[i][0] + product_q[i][1])) << shift_q[i];
      end
      aligned_sign_q <= sign_q;
      special_2_q <= special_1_q;
    end
  end

  // Stage 3: exact signed sum as sign and magnitude. Both differences are
  // formed so that the magnitude needs no second carry chain.
  logic [MagWidth-1:0] sum;
  logic [MagWidth:0] difference_ab;
  logic [MagWidth-1:0] difference_ba;
  logic [MagWidth-1:0] magnitude_q;
  logic magnitude_sign_q;
  special_t special_3_q;

  assign sum = aligned_q[0] + aligned_q[1];
  assign difference_ab = {1'b0, aligned_q[0]} - {1'b0, aligned_q[1]};
  assign difference_ba = aligned_q[1] - aligned_q[0];

  always_ff @(posedge clk) begin
    if (en) begin
      if (aligned_sign_q[0] == aligned_sign_q[1]) begin
        magnitude_q <= sum;
        magnitude_sign_q <= aligned_sign_q[0];
      end else if (!difference_ab[MagWidth]) begin
        magnitude_q <= difference_ab[MagWidth-1:0];
        magnitude_sign_q <= aligned_sign_q[0];
      end else begin
        magnitude_q <= difference_ba;
        magnitude_sign_q <= aligned_sign_q[1];
      end
      special_3_q <= special_2_q;
    end
  end

  // Stage 4: leading one
  logic [LeadWidth-1:0] lead;
  logic [LeadWidth-1:0] lead_q;
  logic zero_q;
  logic [MagWidth-1:0] magnitude_4_q;
  logic sign_4_q;
  special_t special_4_q;

  always_comb begin
    lead = '0;
    for (int i = 0; i < MagWidth; i++) begin
      if (magnitude_q[i]) begin
        lead = LeadWidth'(i);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      lead_q <= lead;
      zero_q <= magnitude_q == '0;
      magnitude_4_q <= magnitude_q;
      sign_4_q <= magnitude_sign_q;
      special_4_q <= special_3_q;
    end
  end

  // Stage 5: normalize. Results below 2^-14 take the shift of the smallest
  // normal and exponent field 0, which gives the subnormal encoding.
  logic normal;
  logic [LeadWidth-1:0] normal_shift;
  logic [MagWidth-1:0] normalized;
  logic [LeadWidth-1:0] exponent_5_q;
  logic [FP16_MAN_W-1:0] mantissa_5_q;
  logic round_5_q;
  logic sticky_5_q;
  logic zero_5_q;
  logic sign_5_q;
  special_t special_5_q;

  assign normal = lead_q >= LeadWidth'(MinNormalLead);
  assign normal_shift = normal ? LeadWidth'(MagWidth - 1) - lead_q
                               : LeadWidth'(MagWidth - 1 - MinNormalLead);
  assign normalized = magnitude_4_q << normal_shift;

  always_ff @(posedge clk) begin
    if (en) begin
      exponent_5_q <= normal ? lead_q - LeadWidth'(ExpBias) : '0;
      mantissa_5_q <= normalized[MagWidth-2-:FP16_MAN_W];
      round_5_q <= normalized[MagWidth-2-FP16_MAN_W];
      sticky_5_q <= normalized[MagWidth-3-FP16_MAN_W:0] != '0;
      zero_5_q <= zero_q;
      sign_5_q <= sign_4_q;
      special_5_q <= special_4_q;
    end
  end

  // Stage 6: round to nearest even. A carry out of the mantissa moves to the
  // next exponent, and out of exponent 30 it lands on the Inf encoding.
  logic round_up;
  logic [14:0] rounded;

  assign round_up = round_5_q && (sticky_5_q || mantissa_5_q[0]);
  assign rounded  = {exponent_5_q[FP16_EXP_W-1:0], mantissa_5_q} + 15'(round_up);

  always_ff @(posedge clk) begin
    if (en) begin
      if (special_5_q.is_nan) begin
        y <= FP16_QNAN;
      end else if (special_5_q.is_inf) begin
        y <= {special_5_q.sign, FP16_POS_INF[14:0]};
      end else if (zero_5_q) begin
        y <= FP16_ZERO;
      end else if (exponent_5_q >= LeadWidth'(31)) begin
        y <= {sign_5_q, FP16_POS_INF[14:0]};
      end else begin
        y <= {sign_5_q, rounded};
      end
    end
  end

endmodule
