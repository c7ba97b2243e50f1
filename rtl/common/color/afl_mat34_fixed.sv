// 3x4 matrix on signed fixed-point components with S5.16 coefficients
//
// Each input is split into an unsigned lower and a signed upper half and each
// coefficient likewise, so that a product is four partial products of at most
// 14 x 16 bits. The twelve partial products of a row, the offset and the
// rounding half are summed exactly in carry-save form. The final add runs in
// two halves: the low half and both possible high halves (carry in 0 and 1)
// are added side by side, and the low half's carry then picks one. The sum is rounded
// half up at 2^-16 and saturated to the component width. A bypassed item
// leaves with its input, after the same latency.
module afl_mat34_fixed #(
    parameter int unsigned W = 20
) (
    input  logic                             clk,
    input  logic                             en,
    input  logic                             enable,
    input  afl_pkg::afl_mat34_t              matrix,
    input  logic                [2:0][W-1:0] in_value,
    output logic                [2:0][W-1:0] out_value
);
  import afl_color_pkg::*;

  localparam int unsigned Latency = MAT_FIXED_LATENCY;
  localparam int unsigned HalfW = 16;
  localparam int unsigned InLowW = W / 2;
  localparam int unsigned InHighW = W - InLowW;
  localparam int unsigned SumW = W + 34;
  localparam int unsigned LowW = SumW / 2;
  localparam int unsigned HighW = SumW - LowW;
  localparam logic signed [W-1:0] MaxValue = {1'b0, {(W - 1) {1'b1}}};
  localparam logic signed [W-1:0] MinValue = {1'b1, {(W - 1) {1'b0}}};

  if (Latency != 6) begin : g_latency_check
    $error("afl_mat34_fixed: MAT_FIXED_LATENCY must match the stages below");
  end

  // Stage 1: inputs and coefficients
  logic [2:0][W-1:0] value_q;
  afl_pkg::afl_mat34_t matrix_q;
  logic [Latency-2:0] enable_q;
  logic [Latency-2:0][2:0][W-1:0] bypass_q;

  always_ff @(posedge clk) begin
    if (en) begin
      value_q  <= in_value;
      matrix_q <= matrix;
      enable_q <= {enable_q[Latency-3:0], enable};
      bypass_q <= {bypass_q[Latency-3:0], in_value};
    end
  end

  // Stage 2: partial products
  logic [ InLowW+HalfW-1:0] low_low  [3][3];
  logic [ InLowW+HalfW-1:0] low_high [3][3];
  logic [InHighW+HalfW-1:0] high_low [3][3];
  logic [InHighW+HalfW-1:0] high_high[3][3];

  for (genvar row = 0; row < 3; row++) begin : g_row
    for (genvar col = 0; col < 3; col++) begin : g_col
      afl_mul #(
          .A_WIDTH (InLowW),
          .B_WIDTH (HalfW),
          .A_SIGNED(1'b0),
          .B_SIGNED(1'b0)
      ) u_low_low (
          .a      (value_q[col][InLowW-1:0]),
          .b      (matrix_q[4*row+col][HalfW-1:0]),
          .product(low_low[row][col])
      );

      afl_mul #(
          .A_WIDTH (InLowW),
          .B_WIDTH (HalfW),
          .A_SIGNED(1'b0),
          .B_SIGNED(1'b1)
      ) u_low_high (
          .a      (value_q[col][InLowW-1:0]),
          .b      (matrix_q[4*row+col][31:HalfW]),
          .product(low_high[row][col])
      );

      afl_mul #(
          .A_WIDTH (InHighW),
          .B_WIDTH (HalfW),
          .A_SIGNED(1'b1),
          .B_SIGNED(1'b0)
      ) u_high_low (
          .a      (value_q[col][W-1:InLowW]),
          .b      (matrix_q[4*row+col][HalfW-1:0]),
          .product(high_low[row][col])
      );

      afl_mul #(
          .A_WIDTH (InHighW),
          .B_WIDTH (HalfW),
          .A_SIGNED(1'b1),
          .B_SIGNED(1'b1)
      ) u_high_high (
          .a      (value_q[col][W-1:InLowW]),
          .b      (matrix_q[4*row+col][31:HalfW]),
          .product(high_high[row][col])
      );
    end
  end

  logic [InLowW+HalfW-1:0] low_low_q[3][3];
  logic signed [InLowW+HalfW-1:0] low_high_q[3][3];
  logic signed [InHighW+HalfW-1:0] high_low_q[3][3];
  logic signed [InHighW+HalfW-1:0] high_high_q[3][3];
  logic signed [31:0] offset_q[3];

  always_ff @(posedge clk) begin
    if (en) begin
      for (int row = 0; row < 3; row++) begin
        for (int col = 0; col < 3; col++) begin
          low_low_q[row][col]   <= low_low[row][col];
          low_high_q[row][col]  <= low_high[row][col];
          high_low_q[row][col]  <= high_low[row][col];
          high_high_q[row][col] <= high_high[row][col];
        end
        offset_q[row] <= matrix_q[4*row+3];
      end
    end
  end

  // Stage 3: carry-save sum of the partial products, the offset and the
  // rounding half
  localparam int unsigned Terms = 13;

  function automatic logic [1:0][SumW-1:0] compress(
      input logic [SumW-1:0] a, input logic [SumW-1:0] b, input logic [SumW-1:0] c);
    logic [1:0][SumW-1:0] result;
    result[0] = a ^ b ^ c;
    result[1] = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  logic [2:0][SumW-1:0] save_sum_q;
  logic [2:0][SumW-1:0] save_carry_q;

  always_ff @(posedge clk) begin
    if (en) begin
      for (int row = 0; row < 3; row++) begin
        logic [Terms-1:0][SumW-1:0] term;
        logic [3:0][1:0][SumW-1:0] level1;
        logic [2:0][1:0][SumW-1:0] level2;
        logic [1:0][1:0][SumW-1:0] level3;
        logic [1:0][SumW-1:0] level4;
        logic [1:0][SumW-1:0] level5;
        for (int col = 0; col < 3; col++) begin
          term[4*col]   = SumW'(low_low_q[row][col]);
          term[4*col+1] = SumW'(low_high_q[row][col]) << HalfW;
          term[4*col+2] = SumW'(high_low_q[row][col]) << InLowW;
          term[4*col+3] = SumW'(high_high_q[row][col]) << (InLowW + HalfW);
        end
        term[12] = {(SumW - HalfW)'(offset_q[row]), 1'b1, (HalfW - 1)'(0)};
        for (int k = 0; k < 4; k++) begin
          level1[k] = compress(term[3*k], term[3*k+1], term[3*k+2]);
        end
        level2[0] = compress(level1[0][0], level1[0][1], level1[1][0]);
        level2[1] = compress(level1[1][1], level1[2][0], level1[2][1]);
        level2[2] = compress(level1[3][0], level1[3][1], term[12]);
        level3[0] = compress(level2[0][0], level2[0][1], level2[1][0]);
        level3[1] = compress(level2[1][1], level2[2][0], level2[2][1]);
        level4 = compress(level3[0][0], level3[0][1], level3[1][0]);
        level5 = compress(level4[0], level4[1], level3[1][1]);
        save_sum_q[row]   <= level5[0];
        save_carry_q[row] <= level5[1];
      end
    end
  end

  // Stage 4: low half of the sum, and the high half for either carry
  logic [2:0][LowW:0] low_sum_q;
  logic [2:0][HighW-1:0] high_sum_q;
  logic [2:0][HighW-1:0] high_sum_carry_q;

  always_ff @(posedge clk) begin
    if (en) begin
      for (int row = 0; row < 3; row++) begin
        low_sum_q[row] <= (LowW + 1)'(save_sum_q[row][LowW-1:0]) +
            (LowW + 1)'(save_carry_q[row][LowW-1:0]);
        high_sum_q[row] <= save_sum_q[row][SumW-1:LowW] + save_carry_q[row][SumW-1:LowW];
        high_sum_carry_q[row] <= save_sum_q[row][SumW-1:LowW] +
            save_carry_q[row][SumW-1:LowW] + HighW'(1);
      end
    end
  end

  // Stage 5: the high half that the low half's carry picks
  logic signed [SumW-1:0] sum_q[3];

  always_ff @(posedge clk) begin
    if (en) begin
      for (int row = 0; row < 3; row++) begin
        sum_q[row][LowW-1:0] <= low_sum_q[row][LowW-1:0];
        sum_q[row][SumW-1:LowW] <= low_sum_q[row][LowW] ? high_sum_carry_q[row] : high_sum_q[row];
      end
    end
  end

  // Stage 6: round and saturate. The sum is out of range when the bits above
  // the result's sign differ from the sum's sign, a test without a compare.
  always_ff @(posedge clk) begin
    if (en) begin
      for (int row = 0; row < 3; row++) begin
        logic [SumW-HalfW-W-1:0] above;
        logic negative;
        negative = sum_q[row][SumW-1];
        above = sum_q[row][SumW-2:HalfW+W-1];
        if (!enable_q[Latency-2]) begin
          out_value[row] <= bypass_q[Latency-2][row];
        end else if (!negative && above != '0) begin
          out_value[row] <= MaxValue;
        end else if (negative && above != '1) begin
          out_value[row] <= MinValue;
        end else begin
          out_value[row] <= sum_q[row][HalfW+:W];
        end
      end
    end
  end

endmodule
