// 3x4 matrix on signed fixed-point components with S5.16 coefficients
//
// Each coefficient is split into a signed upper and an unsigned lower half so
// that a product is two narrow multiplies, recombined in the next stage. The
// three products and the offset are summed exactly, rounded half up at 2^-16
// and saturated to the component width. A bypassed item leaves with its
// input, after the same latency.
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

  localparam int unsigned HalfW = 16;
  localparam int unsigned ProductW = W + 32;
  localparam int unsigned SumW = ProductW + 2;
  localparam logic signed [W-1:0] MaxValue = {1'b0, {(W - 1) {1'b1}}};
  localparam logic signed [W-1:0] MinValue = {1'b1, {(W - 1) {1'b0}}};

  // Stage 1: half products
  logic signed [W+HalfW:0] low_q[3][3];
  logic signed [W+HalfW-1:0] high_q[3][3];
  logic signed [31:0] offset_q[3];
  logic [3:0] enable_q;
  logic [3:0][2:0][W-1:0] bypass_q;

  always_ff @(posedge clk) begin
    if (en) begin
      for (int row = 0; row < 3; row++) begin
        for (int col = 0; col < 3; col++) begin
          low_q[row][col] <= $signed(in_value[col]) * $signed({1'b0, matrix[4*row+col][HalfW-1:0]});
          high_q[row][col] <= $signed(in_value[col]) * $signed(matrix[4*row+col][31:HalfW]);
        end
        offset_q[row] <= matrix[4*row+3];
      end
      enable_q <= {enable_q[2:0], enable};
      bypass_q <= {bypass_q[2:0], in_value};
    end
  end

  // Stage 2: whole products
  logic signed [ProductW-1:0] product_q[3][3];
  logic signed [31:0] offset_q2[3];

  always_ff @(posedge clk) begin
    if (en) begin
      for (int row = 0; row < 3; row++) begin
        for (int col = 0; col < 3; col++) begin
          product_q[row][col] <= (ProductW'(high_q[row][col]) <<< HalfW) + ProductW'(low_q[row][col]);
        end
        offset_q2[row] <= offset_q[row];
      end
    end
  end

  // Stage 3: pairs
  logic signed [SumW-1:0] pair0_q[3];
  logic signed [SumW-1:0] pair1_q[3];

  always_ff @(posedge clk) begin
    if (en) begin
      for (int row = 0; row < 3; row++) begin
        pair0_q[row] <= SumW'(product_q[row][0]) + SumW'(product_q[row][1]);
        pair1_q[row] <= SumW'(product_q[row][2]) + (SumW'(offset_q2[row]) <<< HalfW);
      end
    end
  end

  // Stage 4: sum
  logic signed [SumW-1:0] sum_q[3];

  always_ff @(posedge clk) begin
    if (en) begin
      for (int row = 0; row < 3; row++) begin
        sum_q[row] <= pair0_q[row] + pair1_q[row];
      end
    end
  end

  // Stage 5: round and saturate
  logic signed [SumW-1:0] rounded[3];

  always_comb begin
    for (int row = 0; row < 3; row++) begin
      rounded[row] = (sum_q[row] + SumW'(32768)) >>> HalfW;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      for (int row = 0; row < 3; row++) begin
        if (!enable_q[3]) begin
          out_value[row] <= bypass_q[3][row];
        end else if (rounded[row] > SumW'(MaxValue)) begin
          out_value[row] <= MaxValue;
        end else if (rounded[row] < SumW'(MinValue)) begin
          out_value[row] <= MinValue;
        end else begin
          out_value[row] <= rounded[row][W-1:0];
        end
      end
    end
  end

endmodule
