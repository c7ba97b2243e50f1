// OCSC1, the 3x4 output matrix on the OETF codes. The item carries the
// result clamped to [0, 65535], as the formatter reads it.
module afl_out_ocsc1
  import afl_pkg::*;
  import afl_out_pkg::*;
  import afl_color_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 en,
    input  logic                                                 enable,
    input  afl_mat34_t                                           matrix,
    input  afl_drain_t                                           in_item,
    input  logic       [PPC-1:0][2:0][afl_color_pkg::CODE_W-1:0] in_code,
    output afl_drain_t                                           out_item
);

  if (MAT_FIXED_LATENCY != OCSC1_LATENCY) begin : g_latency_check
    $error("OCSC1 latency differs from OCSC1_LATENCY");
  end

  logic [PPC-1:0][2:0][afl_color_pkg::CODE_W-1:0] result;
  afl_drain_t item_q;
  logic enable_q;

  // Each lane multiplies by its own copy of the coefficients, because one
  // register would drive the products of every lane. keep holds the copies
  // apart through synthesis.
  for (genvar lane = 0; lane < PPC; lane++) begin : g_lane
    (* keep *) afl_mat34_t matrix_q;

    always_ff @(posedge clk) begin
      matrix_q <= matrix;
    end

    afl_mat34_fixed #(
        .W(afl_color_pkg::CODE_W)
    ) u_matrix (
        .clk      (clk),
        .en       (en),
        .enable   (1'b1),
        .matrix   (matrix_q),
        .in_value (in_code[lane]),
        .out_value(result[lane])
    );
  end

  afl_delay #(
      .WIDTH($bits(afl_drain_t) + 1),
      .DEPTH(MAT_FIXED_LATENCY)
  ) u_item (
      .clk     (clk),
      .enable  (en),
      .in_data ({in_item, enable}),
      .out_data({item_q, enable_q})
  );

  always_comb begin
    logic signed [afl_color_pkg::CODE_W-1:0] code;
    code = '0;
    out_item = item_q;
    if (enable_q) begin
      for (int lane = 0; lane < PPC; lane++) begin
        for (int c = 0; c < 3; c++) begin
          code = $signed(result[lane][c]);
          out_item.pixel[lane].color[c] = code < 0 ? '0 : code > 65535 ? 16'hFFFF : 16'(code);
        end
      end
    end
  end

endmodule
