// Assertions for afl_rsmp_horiz
module afl_rsmp_horiz_chk
  import afl_pkg::*;
  import afl_src_pkg::*;
  import afl_rsmp_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           segment_valid,
    input logic                           segment_ready,
    input afl_src_pixel_t [FP_PIXELS-1:0] segment,
    input logic                           plan_valid,
    input logic                           plan_ready,
    input strip_plan_t                    plan,
    input logic                           beat_valid,
    input logic                           beat_ready,
    input strip_beat_t                    beat
);

  // Handshakes
  a_segment_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      segment_valid && !segment_ready |=> segment_valid && $stable(
      segment
  ));
  a_plan_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_valid && !plan_ready |=> plan_valid && $stable(
      plan
  ));
  a_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && !beat_ready |=> beat_valid && $stable(
      beat
  ));

  // A write names a row of its band and at least one quad
  a_plan_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_valid && plan.write |-> plan.quad_en != '0 && plan.band_rows != '0
          && plan.band_rows <= STRIP_BAND_W'(STRIP_BAND_ROWS) && plan.band_row < plan.band_rows);

  // Taps of written lanes that carry a coefficient but lie past the window
  logic [2*PPC-1:0] tap_outside;

  always_comb begin
    for (int lane = 0; lane < 2 * PPC; lane++) begin
      tap_outside[lane] = 1'b0;
      for (int k = 0; k < LONG_TAPS; k++) begin
        if (plan.quad_en[lane>>PPC_W] && plan.coef[lane][k] != '0
            && (STRIP_WINDOW_W + 1)'(plan.offset[lane]) + (STRIP_WINDOW_W + 1)'(k)
            >= (STRIP_WINDOW_W + 1)'(STRIP_WINDOW_COLS)) begin
          tap_outside[lane] = 1'b1;
        end
      end
    end
  end

  // The stage clamps taps past the window to its last column, which is only
  // safe because the plans give those taps a zero coefficient. A plan with
  // one set passes tap 0 through and ignores its coefficients.
  a_plan_taps_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(plan_valid && plan.write && !plan.one && tap_outside != '0));

endmodule
