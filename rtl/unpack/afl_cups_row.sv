// Chroma of one luma footprint row. The vertical filter runs over the nine
// window columns that the row's horizontal taps can reach, then each of the
// eight footprint columns filters its five taps from those. Six stages, each
// with at most one multiply or one sum. The products are afl_mul instances, so
// synthesis keeps each one whole.
module afl_cups_row
  import afl_pkg::*;
  import afl_cups_pkg::*;
(
    input logic clk,
    input logic enable,

    input afl_sample_t       [        1:0][CUPS_TAPS-1:0][CUPS_SPAN-1:0] span,
    input afl_cups_weights_t                                             vertical,
    input afl_cups_col_t     [FP_COLS-1:0]                               col,
    input logic                                                          unit_range,

    output afl_comp_t [1:0][FP_COLS-1:0] chroma
);

  localparam int unsigned VProductW = SAMPLE_W + CUPS_COEF_W;
  localparam int unsigned ProductW = VProductW + 1;
  localparam int unsigned SumW = ProductW + 3;
  localparam int unsigned HProductW = SRC_COMP_W + CUPS_COEF_W;
  localparam int unsigned HSumW = HProductW + 3;

  typedef logic signed [ProductW-1:0] product_t;
  typedef logic signed [SumW-1:0] sum_t;
  typedef logic signed [HProductW-1:0] hproduct_t;
  typedef logic signed [HSumW-1:0] hsum_t;

  // Vertical products
  logic [1:0][CUPS_SPAN-1:0][CUPS_TAPS-1:0][VProductW-1:0] vertical_product;

  for (genvar comp = 0; comp < 2; comp++) begin : g_vertical_comp
    for (genvar i = 0; i < CUPS_SPAN; i++) begin : g_vertical_span
      for (genvar k = 0; k < CUPS_TAPS; k++) begin : g_vertical_tap
        afl_mul #(
            .A_WIDTH (SAMPLE_W),
            .B_WIDTH (CUPS_COEF_W),
            .A_SIGNED(1'b0),
            .B_SIGNED(1'b1)
        ) u_mul (
            .a      (span[comp][k][i]),
            .b      (vertical[k]),
            .product(vertical_product[comp][i][k])
        );
      end
    end
  end

  product_t [1:0][CUPS_SPAN-1:0][CUPS_TAPS-1:0] product_1;
  afl_cups_col_t [FP_COLS-1:0] col_1;
  logic unit_1;

  always_ff @(posedge clk) begin
    if (enable) begin
      for (int comp = 0; comp < 2; comp++) begin
        for (int i = 0; i < CUPS_SPAN; i++) begin
          for (int k = 0; k < CUPS_TAPS; k++) begin
            product_1[comp][i][k] <= product_t'($signed(vertical_product[comp][i][k]));
          end
        end
      end
      col_1  <= col;
      unit_1 <= unit_range;
    end
  end

  // Vertical sums
  sum_t [1:0][CUPS_SPAN-1:0] sum_2;
  afl_cups_col_t [FP_COLS-1:0] col_2;
  logic unit_2;

  always_ff @(posedge clk) begin
    if (enable) begin
      for (int comp = 0; comp < 2; comp++) begin
        for (int i = 0; i < CUPS_SPAN; i++) begin
          sum_t total;
          total = 128;
          for (int k = 0; k < CUPS_TAPS; k++) total += sum_t'(product_1[comp][i][k]);
          sum_2[comp][i] <= total;
        end
      end
      col_2  <= col_1;
      unit_2 <= unit_1;
    end
  end

  // Vertical rounding and saturation
  afl_comp_t [1:0][CUPS_SPAN-1:0] vert_3;
  afl_cups_col_t [FP_COLS-1:0] col_3;
  logic unit_3;

  always_ff @(posedge clk) begin
    if (enable) begin
      for (int comp = 0; comp < 2; comp++) begin
        for (int i = 0; i < CUPS_SPAN; i++) begin
          sum_t shifted;
          shifted = sum_2[comp][i] >>> 8;
          if (shifted > sum_t'(V_MAX)) begin
            vert_3[comp][i] <= SRC_COMP_W'(V_MAX);
          end else if (shifted < sum_t'(V_MIN)) begin
            vert_3[comp][i] <= SRC_COMP_W'(V_MIN);
          end else begin
            vert_3[comp][i] <= SRC_COMP_W'(shifted);
          end
        end
      end
      col_3  <= col_2;
      unit_3 <= unit_2;
    end
  end

  // Horizontal taps
  afl_comp_t [1:0][FP_COLS-1:0][CUPS_TAPS-1:0] tap;

  always_comb begin
    for (int comp = 0; comp < 2; comp++) begin
      for (int c = 0; c < FP_COLS; c++) begin
        for (int k = 0; k < CUPS_TAPS; k++) begin
          tap[comp][c][k] = '0;
          for (int i = 0; i < CUPS_SPAN; i++) begin
            if (col_3[c].index[k] == CUPS_SPAN_W'(i)) tap[comp][c][k] = vert_3[comp][i];
          end
        end
      end
    end
  end

  // Horizontal products
  hproduct_t [1:0][FP_COLS-1:0][CUPS_TAPS-1:0] horizontal_product;

  for (genvar comp = 0; comp < 2; comp++) begin : g_horizontal_comp
    for (genvar c = 0; c < FP_COLS; c++) begin : g_horizontal_col
      for (genvar k = 0; k < CUPS_TAPS; k++) begin : g_horizontal_tap
        afl_mul #(
            .A_WIDTH (SRC_COMP_W),
            .B_WIDTH (CUPS_COEF_W),
            .A_SIGNED(1'b1),
            .B_SIGNED(1'b1)
        ) u_mul (
            .a      (tap[comp][c][k]),
            .b      (col_3[c].weight[k]),
            .product(horizontal_product[comp][c][k])
        );
      end
    end
  end

  hproduct_t [1:0][FP_COLS-1:0][CUPS_TAPS-1:0] product_4;
  logic unit_4;

  always_ff @(posedge clk) begin
    if (enable) begin
      product_4 <= horizontal_product;
      unit_4 <= unit_3;
    end
  end

  // Horizontal sums
  hsum_t [1:0][FP_COLS-1:0] sum_5;
  logic unit_5;

  always_ff @(posedge clk) begin
    if (enable) begin
      for (int comp = 0; comp < 2; comp++) begin
        for (int c = 0; c < FP_COLS; c++) begin
          hsum_t total;
          total = 128;
          for (int k = 0; k < CUPS_TAPS; k++) total += hsum_t'(product_4[comp][c][k]);
          sum_5[comp][c] <= total;
        end
      end
      unit_5 <= unit_4;
    end
  end

  // Rounding and output clamp
  always_ff @(posedge clk) begin
    if (enable) begin
      for (int comp = 0; comp < 2; comp++) begin
        for (int c = 0; c < FP_COLS; c++) begin
          chroma[comp][c] <= out_clamp(32'(sum_5[comp][c] >>> 8), unit_5);
        end
      end
    end
  end

endmodule
