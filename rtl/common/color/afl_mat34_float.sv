// 3x4 matrix on FP32 components with S5.16 coefficients, rounded once
//
// Every product of a 24-bit significand and a coefficient magnitude is built
// from four registered partial products and placed exactly in a 94-bit
// accumulator in units of 2^-60, which holds any input that is a multiple of
// 2^-44 and below 2^16 (all curve, FP16 and code values in the pipeline). The
// accumulator is summed in five segments, the sum and its negation side by
// side, and the magnitude is normalized by a segment search and a coarse and
// a fine shift, then rounded to nearest even, to FP32 or to FP16. NaN and
// infinite inputs are resolved on the side and override the result in the
// last stage.
//
// WIDE_INPUT moves the accumulator to units of 2^-64 and widens it to 101
// bits, for inputs that are multiples of 2^-48 below 2^20 (the direct inverse
// PQ scaling).
module afl_mat34_float #(
    parameter bit OUT_FP16   = 1'b0,
    parameter bit WIDE_INPUT = 1'b0
) (
    input  logic                            clk,
    input  logic                            en,
    input  logic                            enable,
    input  afl_pkg::afl_mat34_t             matrix,
    input  logic                [2:0][31:0] in_value,
    output logic                [2:0][31:0] out_value  // FP16 in bits 15:0 when OUT_FP16
);
  import afl_color_pkg::*;

  localparam int unsigned FracBits = WIDE_INPUT ? 64 : 60;  // accumulator unit 2^-FracBits
  localparam int unsigned AccW = WIDE_INPUT ? 101 : 94;
  localparam int unsigned SigHalfW = 12;
  localparam int unsigned ScaleHalfW = 16;
  localparam int unsigned PartialW = SigHalfW + ScaleHalfW;
  localparam int unsigned ProductW = 56;
  localparam int unsigned UpperW = ProductW - SigHalfW;  // product bits above the lowest partial
  localparam int unsigned UpperLowW = UpperW / 2;
  localparam int unsigned UpperHighW = UpperW - UpperLowW;
  localparam int unsigned LeadW = 7;
  localparam int unsigned ExpAlign = 166 - FracBits;  // accumulator shift is exponent - ExpAlign
  localparam int unsigned Latency = MAT_FLOAT_LATENCY;
  localparam logic [30:0] Fp32Overflow = 31'h477F_F000;  // 65520

  if (Latency != 13) begin : g_latency_check
    $error("afl_mat34_float: MAT_FLOAT_LATENCY must match the stages below");
  end

  typedef struct packed {
    logic is_nan;
    logic is_inf;
    logic sign;
  } special_t;

  typedef struct packed {
    logic       left;
    logic [7:0] amount;
  } place_t;

  // Stage 1: coefficient magnitudes and input decode. Zero, NaN and infinite
  // inputs get a zero significand, so their products are zero.
  logic [2:0][23:0] significand_q;
  place_t [2:0] place_q;
  logic [2:0][2:0][31:0] scale_q;
  logic [2:0][2:0] product_sign_q;
  logic [2:0][31:0] offset_q1;
  special_t [2:0] special_q;
  logic [Latency-2:0] enable_q;
  logic [Latency-2:0][2:0][31:0] bypass_q;

  always_ff @(posedge clk) begin
    if (en) begin
      for (int row = 0; row < 3; row++) begin
        logic [2:0] product_inf;
        logic [2:0] product_nan;
        logic [2:0] product_sign;
        for (int col = 0; col < 3; col++) begin
          logic [31:0] coefficient;
          logic [7:0] exponent;
          logic input_nan;
          logic input_inf;
          coefficient = matrix[4*row+col];
          exponent = in_value[col][30:23];
          input_nan = exponent == '1 && in_value[col][22:0] != '0;
          input_inf = exponent == '1 && in_value[col][22:0] == '0;
          scale_q[row][col] <= coefficient[31] ? -coefficient : coefficient;
          product_nan[col]  = input_nan || (input_inf && coefficient == '0);
          product_inf[col]  = input_inf && coefficient != '0;
          product_sign[col] = in_value[col][31] ^ coefficient[31];
        end
        product_sign_q[row] <= product_sign;
        special_q[row].is_nan <= product_nan != '0 ||
            ((product_inf & product_sign) != '0 && (product_inf & ~product_sign) != '0);
        special_q[row].is_inf <= product_inf != '0;
        special_q[row].sign <= (product_inf & product_sign) != '0;
        offset_q1[row] <= matrix[4*row+3];
      end
      for (int col = 0; col < 3; col++) begin
        logic [7:0] exponent;
        exponent = in_value[col][30:23];
        if (exponent != '0 && exponent != '1) begin
          significand_q[col] <= {1'b1, in_value[col][22:0]};
        end else begin
          significand_q[col] <= '0;
        end
        place_q[col].left <= exponent >= 8'(ExpAlign);
        place_q[col].amount <= exponent >= 8'(ExpAlign) ? exponent - 8'(ExpAlign) :
            8'(ExpAlign) - exponent;
      end
      enable_q <= {enable_q[Latency-3:0], enable};
      bypass_q <= {bypass_q[Latency-3:0], in_value};
    end
  end

  // Stage 2: partial products
  logic [PartialW-1:0] low_low  [3][3];
  logic [PartialW-1:0] low_high [3][3];
  logic [PartialW-1:0] high_low [3][3];
  logic [PartialW-1:0] high_high[3][3];

  for (genvar row = 0; row < 3; row++) begin : g_row
    for (genvar col = 0; col < 3; col++) begin : g_col
      afl_mul #(
          .A_WIDTH(SigHalfW),
          .B_WIDTH(ScaleHalfW)
      ) u_low_low (
          .a      (significand_q[col][SigHalfW-1:0]),
          .b      (scale_q[row][col][ScaleHalfW-1:0]),
          .product(low_low[row][col])
      );

      afl_mul #(
          .A_WIDTH(SigHalfW),
          .B_WIDTH(ScaleHalfW)
      ) u_low_high (
          .a      (significand_q[col][SigHalfW-1:0]),
          .b      (scale_q[row][col][31:ScaleHalfW]),
          .product(low_high[row][col])
      );

      afl_mul #(
          .A_WIDTH(SigHalfW),
          .B_WIDTH(ScaleHalfW)
      ) u_high_low (
          .a      (significand_q[col][23:SigHalfW]),
          .b      (scale_q[row][col][ScaleHalfW-1:0]),
          .product(high_low[row][col])
      );

      afl_mul #(
          .A_WIDTH(SigHalfW),
          .B_WIDTH(ScaleHalfW)
      ) u_high_high (
          .a      (significand_q[col][23:SigHalfW]),
          .b      (scale_q[row][col][31:ScaleHalfW]),
          .product(high_high[row][col])
      );
    end
  end

  logic [2:0][2:0][PartialW-1:0] low_low_q;
  logic [2:0][2:0][PartialW-1:0] low_high_q;
  logic [2:0][2:0][PartialW-1:0] high_low_q;
  logic [2:0][2:0][PartialW-1:0] high_high_q;
  logic [2:0][2:0] sign_q;
  place_t [2:0] place_q2;
  logic [2:0][31:0] offset_q;
  special_t [Latency-2:1][2:0] special_pipe_q;

  always_ff @(posedge clk) begin
    if (en) begin
      for (int row = 0; row < 3; row++) begin
        for (int col = 0; col < 3; col++) begin
          low_low_q[row][col]   <= low_low[row][col];
          low_high_q[row][col]  <= low_high[row][col];
          high_low_q[row][col]  <= high_low[row][col];
          high_high_q[row][col] <= high_high[row][col];
        end
      end
      sign_q <= product_sign_q;
      place_q2 <= place_q;
      offset_q <= offset_q1;
      special_pipe_q[1] <= special_q;
      for (int s = 2; s < Latency - 1; s++) begin
        special_pipe_q[s] <= special_pipe_q[s-1];
      end
    end
  end

  // Stage 3: partial products in carry-save form above the lowest twelve
  // bits, and the lower half of their add
  function automatic logic [1:0][UpperW-1:0] compress_upper(
      input logic [UpperW-1:0] a, input logic [UpperW-1:0] b, input logic [UpperW-1:0] c);
    logic [1:0][UpperW-1:0] result;
    result[0] = a ^ b ^ c;
    result[1] = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  logic [2:0][2:0][SigHalfW+UpperLowW-1:0] product_low_q;
  logic [2:0][2:0] product_carry_q;
  logic [2:0][2:0][UpperHighW-1:0] upper_sum_q;
  logic [2:0][2:0][UpperHighW-1:0] upper_carry_q;
  logic [2:0][2:0] sign_q3;
  place_t [2:0] place_q3;
  logic [2:0][31:0] offset_q3;

  always_ff @(posedge clk) begin
    if (en) begin
      for (int row = 0; row < 3; row++) begin
        for (int col = 0; col < 3; col++) begin
          logic [1:0][UpperW-1:0] level1;
          logic [1:0][UpperW-1:0] level2;
          logic [UpperLowW:0] low;
          level1 = compress_upper(
            UpperW'(low_low_q[row][col][PartialW-1:SigHalfW]),
            UpperW'(high_low_q[row][col]),
            UpperW'(low_high_q[row][col]) << (ScaleHalfW - SigHalfW)
          );
          level2 =
              compress_upper(level1[0], level1[1], UpperW'(high_high_q[row][col]) << ScaleHalfW);
          low = (UpperLowW + 1)'(level2[0][UpperLowW-1:0]) +
              (UpperLowW + 1)'(level2[1][UpperLowW-1:0]);
          product_low_q[row][col] <= {low[UpperLowW-1:0], low_low_q[row][col][SigHalfW-1:0]};
          product_carry_q[row][col] <= low[UpperLowW];
          upper_sum_q[row][col] <= level2[0][UpperW-1:UpperLowW];
          upper_carry_q[row][col] <= level2[1][UpperW-1:UpperLowW];
        end
      end
      sign_q3   <= sign_q;
      place_q3  <= place_q2;
      offset_q3 <= offset_q;
    end
  end

  // Stage 4: upper half of each product, placed in the accumulator. A
  // negative term is held inverted and its +1 is added in stage 5.
  logic signed [AccW-1:0] term_q[3][4];
  logic [2:0][1:0] negatives_q;

  always_ff @(posedge clk) begin
    if (en) begin
      for (int row = 0; row < 3; row++) begin
        for (int col = 0; col < 3; col++) begin
          logic [ProductW-1:0] product;
          logic [AccW-1:0] placed;
          product[SigHalfW+UpperLowW-1:0] = product_low_q[row][col];
          product[ProductW-1:SigHalfW+UpperLowW] = upper_sum_q[row][col] +
              upper_carry_q[row][col] + UpperHighW'(product_carry_q[row][col]);
          if (place_q3[col].left) begin
            placed = AccW'(product) << place_q3[col].amount;
          end else begin
            placed = AccW'(product) >> place_q3[col].amount;
          end
          term_q[row][col] <= sign_q3[row][col] ? ~placed : placed;
        end
        term_q[row][3]   <= $signed(AccW'($signed(offset_q3[row]))) <<< (FracBits - 16);
        negatives_q[row] <= 2'(sign_q3[row][0]) + 2'(sign_q3[row][1]) + 2'(sign_q3[row][2]);
      end
    end
  end

  // Stages 5 to 9: carry-save sum, then its final add in five segments, one
  // per stage. The negation is formed beside it without a third operand: for
  // the pair x and y, x + y - 1 is the pair ~(x ^ y) and (x | y) << 1, whose
  // segments add with a one-bit carry like the sum's, and the negated sum is
  // the inverse of that total. A segment takes the top bit of x | y of the
  // segment below it from a register of its own.
  localparam int unsigned Parts = 5;
  localparam int unsigned PartW = (AccW + Parts - 1) / Parts;
  localparam int unsigned TopLsb = (Parts - 1) * PartW;
  localparam int unsigned TopW = AccW - TopLsb;

  function automatic logic [1:0][AccW-1:0] compress(
      input logic [AccW-1:0] a, input logic [AccW-1:0] b, input logic [AccW-1:0] c);
    logic [1:0][AccW-1:0] result;
    result[0] = a ^ b ^ c;
    result[1] = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  // Segments done at the bottom, carry-save operands still to add above them
  logic [Parts-1:0][2:0][AccW-1:0] sum_q;
  logic [Parts-1:0][2:0][AccW-1:0] negated_q;
  logic [Parts-2:0][2:0] sum_carry_q;
  logic [Parts-2:0][2:0] negated_carry_q;
  logic [Parts-2:0][2:0] either_top_q;

  always_ff @(posedge clk) begin
    if (en) begin
      for (int row = 0; row < 3; row++) begin
        logic [1:0][AccW-1:0] level1;
        logic [1:0][AccW-1:0] level2;
        logic [1:0][AccW-1:0] level3;
        logic [PartW-1:0] either;
        logic [PartW-1:0] same;
        logic [PartW:0] low;
        logic [PartW:0] less_one;
        level1 = compress(term_q[row][0], term_q[row][1], term_q[row][2]);
        level2 = compress(level1[0], level1[1], term_q[row][3]);
        level3 = compress(level2[0], level2[1], AccW'(negatives_q[row]));
        either = level3[0][PartW-1:0] | level3[1][PartW-1:0];
        same = ~(level3[0][PartW-1:0] ^ level3[1][PartW-1:0]);
        low = (PartW + 1)'(level3[0][PartW-1:0]) + (PartW + 1)'(level3[1][PartW-1:0]);
        less_one = (PartW + 1)'(same) + (PartW + 1)'({either[PartW-2:0], 1'b0});
        sum_q[0][row] <= {level3[0][AccW-1:PartW], low[PartW-1:0]};
        negated_q[0][row] <= {level3[1][AccW-1:PartW], ~less_one[PartW-1:0]};
        sum_carry_q[0][row] <= low[PartW];
        negated_carry_q[0][row] <= less_one[PartW];
        either_top_q[0][row] <= either[PartW-1];

        for (int part = 1; part < Parts - 1; part++) begin
          logic [ AccW-1:0] first;
          logic [ AccW-1:0] second;
          logic [PartW-1:0] first_part;
          logic [PartW-1:0] second_part;
          logic [PartW-1:0] either_part;
          logic [PartW-1:0] same_part;
          logic [  PartW:0] segment;
          logic [  PartW:0] less_one_segment;
          first = sum_q[part-1][row];
          second = negated_q[part-1][row];
          first_part = first[part*PartW+:PartW];
          second_part = second[part*PartW+:PartW];
          either_part = first_part | second_part;
          same_part = ~(first_part ^ second_part);
          segment = (PartW + 1)'(first_part) + (PartW + 1)'(second_part) +
              (PartW + 1)'(sum_carry_q[part-1][row]);
          less_one_segment = (PartW + 1)'(same_part) +
              (PartW + 1)'({either_part[PartW-2:0], either_top_q[part-1][row]}) +
              (PartW + 1)'(negated_carry_q[part-1][row]);
          first[part*PartW+:PartW] = segment[PartW-1:0];
          second[part*PartW+:PartW] = ~less_one_segment[PartW-1:0];
          sum_q[part][row] <= first;
          negated_q[part][row] <= second;
          sum_carry_q[part][row] <= segment[PartW];
          negated_carry_q[part][row] <= less_one_segment[PartW];
          either_top_q[part][row] <= either_part[PartW-1];
        end

        begin
          logic [AccW-1:0] first;
          logic [AccW-1:0] second;
          logic [TopW-1:0] first_part;
          logic [TopW-1:0] second_part;
          logic [TopW-2:0] either_part;
          first = sum_q[Parts-2][row];
          second = negated_q[Parts-2][row];
          first_part = first[AccW-1:TopLsb];
          second_part = second[AccW-1:TopLsb];
          either_part = first_part[TopW-2:0] | second_part[TopW-2:0];
          first[AccW-1:TopLsb] = first_part + second_part + TopW'(sum_carry_q[Parts-2][row]);
          second[AccW-1:TopLsb] = ~(~(first_part ^ second_part) +
              {either_part, either_top_q[Parts-2][row]} +
              TopW'(negated_carry_q[Parts-2][row]));
          sum_q[Parts-1][row] <= first;
          negated_q[Parts-1][row] <= second;
        end
      end
    end
  end

  // Stage 10: magnitude, and the leading one of each segment
  function automatic logic [LeadW-1:0] highest_one(input logic [PartW-1:0] segment);
    logic [LeadW-1:0] position;
    position = '0;
    for (int i = 0; i < PartW; i++) begin
      if (segment[i]) begin
        position = LeadW'(i);
      end
    end
    return position;
  endfunction

  logic [2:0][AccW-1:0] magnitude_q;
  logic [2:0][Parts-1:0] found_q;
  logic [2:0][Parts-1:0][LeadW-1:0] part_lead_q;
  logic [2:0] negative_q;

  always_ff @(posedge clk) begin
    if (en) begin
      for (int row = 0; row < 3; row++) begin
        logic [AccW-1:0] magnitude;
        logic negative;
        negative  = sum_q[Parts-1][row][AccW-1];
        magnitude = negative ? negated_q[Parts-1][row] : sum_q[Parts-1][row];
        for (int part = 0; part < Parts - 1; part++) begin
          found_q[row][part] <= magnitude[part*PartW+:PartW] != '0;
          part_lead_q[row][part] <= LeadW'(part * PartW) + highest_one(
              magnitude[part*PartW+:PartW]
          );
        end
        found_q[row][Parts-1] <= magnitude[AccW-1:TopLsb] != '0;
        part_lead_q[row][Parts-1] <= LeadW'(TopLsb) + highest_one(PartW'(magnitude[AccW-1:TopLsb]));
        magnitude_q[row] <= magnitude;
        negative_q[row] <= negative;
      end
    end
  end

  // Stage 11: leading one and the coarse shift, in steps of 16. The FP16
  // subnormal fields are taken here from the magnitude.
  localparam int unsigned FineW = 4;
  localparam int unsigned SubnormalW = 11;

  logic [2:0][AccW-1:0] coarse_q;
  logic [2:0][FineW-1:0] fine_q;
  logic [2:0][LeadW-1:0] lead_q;
  logic [2:0] negative_q11;
  logic [2:0] zero_q;
  logic [2:0][SubnormalW-1:0] subnormal_q;
  logic [2:0] subnormal_sticky_q;

  always_ff @(posedge clk) begin
    if (en) begin
      for (int row = 0; row < 3; row++) begin
        logic [LeadW-1:0] lead;
        logic [LeadW-1:0] amount;
        lead = '0;
        for (int part = 0; part < Parts; part++) begin
          if (found_q[row][part]) begin
            lead = part_lead_q[row][part];
          end
        end
        amount = LeadW'(AccW - 1) - lead;
        coarse_q[row] <= magnitude_q[row] << {amount[LeadW-1:FineW], FineW'(0)};
        fine_q[row] <= amount[FineW-1:0];
        lead_q[row] <= lead;
        zero_q[row] <= found_q[row] == '0;
        subnormal_q[row] <= magnitude_q[row][FracBits-15-:SubnormalW];
        subnormal_sticky_q[row] <= magnitude_q[row][FracBits-26:0] != '0;
      end
      negative_q11 <= negative_q;
    end
  end

  // Stage 12: fine shift, and the exponents
  logic [2:0][AccW-1:0] normal_q;
  logic [2:0][LeadW-1:0] lead_q12;
  logic [2:0][7:0] exponent_q;
  logic [2:0][4:0] half_exponent_q;
  logic [2:0] negative_q12;
  logic [2:0] zero_q12;
  logic [2:0][SubnormalW-1:0] subnormal_q12;
  logic [2:0] subnormal_sticky_q12;

  always_ff @(posedge clk) begin
    if (en) begin
      for (int row = 0; row < 3; row++) begin
        normal_q[row] <= coarse_q[row] << fine_q[row];
        exponent_q[row] <= 8'(lead_q[row]) + 8'(127 - FracBits);
        half_exponent_q[row] <= 5'(lead_q[row] - LeadW'(FracBits - 15));
      end
      lead_q12 <= lead_q;
      negative_q12 <= negative_q11;
      zero_q12 <= zero_q;
      subnormal_q12 <= subnormal_q;
      subnormal_sticky_q12 <= subnormal_sticky_q;
    end
  end

  // Stage 13: round and pack. FP32 overflow is tested on the value before
  // its rounding increment, so the compare runs beside the increment.
  logic [2:0][31:0] rounded;

  always_comb begin
    for (int row = 0; row < 3; row++) begin
      logic round_bit;
      logic sticky;
      logic increment;
      logic overflow;
      logic [30:0] magnitude;
      round_bit = 1'b0;
      sticky = 1'b0;
      increment = 1'b0;
      overflow = 1'b0;
      rounded[row] = '0;
      if (OUT_FP16) begin
        if (lead_q12[row] >= LeadW'(FracBits + 16)) begin
          magnitude = 31'h7C00;
        end else if (lead_q12[row] >= LeadW'(FracBits - 14)) begin
          round_bit = normal_q[row][AccW-12];
          sticky = normal_q[row][AccW-13:0] != '0;
          magnitude = 31'({half_exponent_q[row], normal_q[row][AccW-2-:10]});
          magnitude = magnitude + 31'(round_bit && (sticky || magnitude[0]));
        end else begin
          round_bit = subnormal_q12[row][0];
          sticky = subnormal_sticky_q12[row];
          magnitude = 31'(subnormal_q12[row][SubnormalW-1:1]);
          magnitude = magnitude + 31'(round_bit && (sticky || magnitude[0]));
        end
        rounded[row] = {16'd0, negative_q12[row] && !zero_q12[row], magnitude[14:0]};
      end else begin
        round_bit = normal_q[row][AccW-25];
        sticky = normal_q[row][AccW-26:0] != '0;
        magnitude = {exponent_q[row], normal_q[row][AccW-2-:23]};
        increment = round_bit && (sticky || magnitude[0]);
        overflow = magnitude >= Fp32Overflow || (increment && magnitude == Fp32Overflow - 31'd1);
        magnitude = magnitude + 31'(increment);
        if (overflow) begin
          magnitude = FP32_POS_INF[30:0];
        end
        if (zero_q12[row]) begin
          magnitude = '0;
        end
        rounded[row] = {negative_q12[row] && !zero_q12[row], magnitude};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      for (int row = 0; row < 3; row++) begin
        special_t special;
        special = special_pipe_q[Latency-2][row];
        if (!enable_q[Latency-2]) begin
          out_value[row] <= OUT_FP16 ? {16'd0, fp32_to_fp16(bypass_q[Latency-2][row])} :
              bypass_q[Latency-2][row];
        end else if (special.is_nan) begin
          out_value[row] <= OUT_FP16 ? 32'h0000_7E00 : FP32_QNAN;
        end else if (special.is_inf) begin
          out_value[row] <= OUT_FP16 ? {16'd0, special.sign, 15'h7C00} :
              {special.sign, FP32_POS_INF[30:0]};
        end else begin
          out_value[row] <= rounded[row];
        end
      end
    end
  end

endmodule
