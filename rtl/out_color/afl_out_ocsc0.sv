// OCSC0, the 3x4 output matrix on the drained FP16 colors, with the output's
// FP16 special-value handling and the OCSC0 warnings of the pixels drained
module afl_out_ocsc0
  import afl_pkg::*;
  import afl_out_pkg::*;
  import afl_color_pkg::*;
  import afl_fp16_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  logic           en,
    input  logic           enable,
    input  afl_mat34_t     matrix,
    input  afl_fp16_mode_e fp16_mode,
    input  logic           in_valid,
    input  afl_drain_t     in_item,
    output afl_drain_t     out_item,
    output afl_fp16_warn_t warn
);

  // The FP16 inputs are widened to FP32 in a stage of their own, because a
  // subnormal needs a leading-one search and a shift. The item waits beside
  // that stage and the float matrix, and takes one more clock for the
  // handling.
  if (MAT_FLOAT_LATENCY + 2 != OCSC0_LATENCY) begin : g_latency_check
    $error("OCSC0 latency differs from OCSC0_LATENCY");
  end

  // Widening
  logic [PPC-1:0][2:0][31:0] widened_q;
  logic enable_q1;

  always_ff @(posedge clk) begin
    if (en) begin
      for (int lane = 0; lane < PPC; lane++) begin
        for (int c = 0; c < 3; c++) begin
          widened_q[lane][c] <= fp16_to_fp32(in_item.pixel[lane].color[c]);
        end
      end
      enable_q1 <= enable;
    end
  end

  // Matrix per lane; a bypassed item leaves with its own values
  afl_drain_t item_q;
  logic enable_q;
  logic valid_q;
  logic [PPC-1:0][2:0][31:0] result;

  for (genvar lane = 0; lane < PPC; lane++) begin : g_lane
    afl_mat34_float #(
        .OUT_FP16(1'b1)
    ) u_matrix (
        .clk      (clk),
        .en       (en),
        .enable   (enable_q1),
        .matrix   (matrix),
        .in_value (widened_q[lane]),
        .out_value(result[lane])
    );
  end

  afl_delay #(
      .WIDTH($bits(afl_drain_t) + 2),
      .DEPTH(MAT_FLOAT_LATENCY + 1)
  ) u_item (
      .clk     (clk),
      .enable  (en),
      .in_data ({in_item, enable, in_valid}),
      .out_data({item_q, enable_q, valid_q})
  );

  // Handling and warnings, one stage
  afl_fp16_warn_t seen;

  always_comb begin
    seen = '0;
    for (int lane = 0; lane < PPC; lane++) begin
      for (int c = 0; c < 3; c++) begin
        logic [15:0] value;
        value = result[lane][c][15:0];
        if (valid_q && enable_q && item_q.pos.lanes[lane]) begin
          seen.nan = seen.nan | fp16_is_nan(value[14:0]);
          seen.neg_inf = seen.neg_inf | (fp16_is_inf(value[14:0]) && value[15]);
          seen.pos_inf = seen.pos_inf | (fp16_is_inf(value[14:0]) && !value[15]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      out_item <= item_q;
      if (enable_q) begin
        for (int lane = 0; lane < PPC; lane++) begin
          for (int c = 0; c < 3; c++) begin
            out_item.pixel[lane].color[c] <= fp16_handle(result[lane][c][15:0], fp16_mode);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      warn <= '0;
    end else begin
      warn <= en ? seen : '0;
    end
  end

endmodule
