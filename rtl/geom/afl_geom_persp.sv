// Perspective and affine positions of a quad. The matrix rows are evaluated
// exactly for lane 0 with the products split into 16-bit halves, the other
// lanes add a multiple of the X coefficient, and each lane then divides by W
// in its own afl_geom_persp_lane. The latency is PERSP_LATENCY clocks of
// enable, with no stall inside.
module afl_geom_persp
  import afl_pkg::*;
  import afl_geom_pkg::*;
(
    input logic           clk,
          afl_cfg_if.unit cfg,
    input logic           enable,

    input afl_coord_t              x,
    input afl_coord_t              y,
    input logic       [SLOT_W-1:0] slot,

    output logic signed [PPC-1:0][PROJ_W-1:0] pu,
    output logic signed [PPC-1:0][PROJ_W-1:0] pv,
    output logic        [PPC-1:0]             invalid
);

  localparam int unsigned Rows = 3;
  localparam int unsigned HalfCoordW = COORD_W + 2;
  localparam int unsigned PartW = 16 + HalfCoordW;
  localparam int unsigned StepW = 32 + 3;

  typedef logic signed [PERSP_W-1:0] term_t;
  typedef logic signed [HalfCoordW-1:0] half_t;
  typedef logic signed [PartW-1:0] part_t;

  // Stage 1: pixel centers in half pixels and the slot's matrix
  half_t xh_1;
  half_t yh_1;
  logic [8:0][31:0] matrix_1;
  logic affine_1;

  logic signed [COORD_W:0] dx_0;
  logic signed [COORD_W:0] dy_0;

  assign dx_0 = $signed({1'b0, x}) - $signed({1'b0, cfg.cfg.slot[slot].dst_rect.left});
  assign dy_0 = $signed({1'b0, y}) - $signed({1'b0, cfg.cfg.slot[slot].dst_rect.top});

  always_ff @(posedge clk) begin
    if (enable) begin
      xh_1 <= {dx_0, 1'b1};
      yh_1 <= {dy_0, 1'b1};
      matrix_1 <= cfg.cfg.slot[slot].persp;
      affine_1 <= !cfg.cfg.slot[slot].ctrl.ipt_mode;
    end
  end

  // Stage 2: halves of m Xh and m Yh, the constant and lane steps
  part_t [Rows-1:0] x_hi_2;
  part_t [Rows-1:0] x_lo_2;
  part_t [Rows-1:0] y_hi_2;
  part_t [Rows-1:0] y_lo_2;
  term_t [Rows-1:0] constant_2;
  logic signed [Rows-1:0][StepW-1:0] step_2;
  logic signed [Rows-1:0][StepW-1:0] triple_2;
  logic affine_2;

  always_ff @(posedge clk) begin
    if (enable) begin
      for (int row = 0; row < Rows; row++) begin
        logic [31:0] mx;
        logic [31:0] my;
        logic [31:0] mc;
        mx = matrix_1[3*row];
        my = matrix_1[3*row+1];
        mc = matrix_1[3*row+2];
        x_hi_2[row] <= $signed(mx[31:16]) * xh_1;
        x_lo_2[row] <= $signed({1'b0, mx[15:0]}) * xh_1;
        y_hi_2[row] <= $signed(my[31:16]) * yh_1;
        y_lo_2[row] <= $signed({1'b0, my[15:0]}) * yh_1;
        constant_2[row] <= term_t'($signed(mc)) <<< (row == Rows - 1 ? 3 : 11);
        step_2[row] <= StepW'($signed(mx)) <<< 1;
        // Lane 3 adds three steps, so its multiple is formed here from the 32-bit word
        triple_2[row] <= (StepW'($signed(mx)) <<< 2) + (StepW'($signed(mx)) <<< 1);
      end
      affine_2 <= affine_1;
    end
  end

  // Stage 3: X and Y terms, lane offsets
  term_t [Rows-1:0] x_term_3;
  term_t [Rows-1:0] y_term_3;
  term_t [Rows-1:0] constant_3;
  term_t [Rows-1:0][PPC-1:0] lane_step_3;
  logic affine_3;

  always_ff @(posedge clk) begin
    if (enable) begin
      for (int row = 0; row < Rows; row++) begin
        x_term_3[row]   <= (term_t'(x_hi_2[row]) <<< 16) + term_t'(x_lo_2[row]);
        y_term_3[row]   <= (term_t'(y_hi_2[row]) <<< 16) + term_t'(y_lo_2[row]);
        constant_3[row] <= constant_2[row];
        for (int lane = 0; lane < PPC; lane++) begin
          case (lane)
            0: lane_step_3[row][lane] <= '0;
            1: lane_step_3[row][lane] <= term_t'($signed(step_2[row]));
            2: lane_step_3[row][lane] <= term_t'($signed(step_2[row])) <<< 1;
            default: lane_step_3[row][lane] <= term_t'($signed(triple_2[row]));
          endcase
        end
      end
      affine_3 <= affine_2;
    end
  end

  // Stages 4 to 7: U, V and W per lane. The four terms meet in two carry-save
  // stages, and the one carry chain is split in halves, because a 49-bit add
  // does not fit a clock.
  localparam int unsigned LowW = PERSP_W / 2;
  localparam int unsigned HighW = PERSP_W - LowW;

  typedef struct packed {
    term_t sum;
    term_t carry;
  } saved_t;

  function automatic saved_t compress(input term_t a, input term_t b, input term_t c);
    saved_t r;
    r.sum   = a ^ b ^ c;
    r.carry = ((a & b) | (a & c) | (b & c)) <<< 1;
    return r;
  endfunction

  saved_t [Rows-1:0] base_4;
  term_t [Rows-1:0][PPC-1:0] step_4;
  logic affine_4;

  always_ff @(posedge clk) begin
    if (enable) begin
      for (int row = 0; row < Rows; row++) begin
        base_4[row] <= compress(x_term_3[row], y_term_3[row], constant_3[row]);
      end
      step_4   <= lane_step_3;
      affine_4 <= affine_3;
    end
  end

  saved_t [Rows-1:0][PPC-1:0] saved_5;
  logic affine_5;

  always_ff @(posedge clk) begin
    if (enable) begin
      for (int row = 0; row < Rows; row++) begin
        for (int lane = 0; lane < PPC; lane++) begin
          saved_5[row][lane] <= compress(base_4[row].sum, base_4[row].carry, step_4[row][lane]);
        end
      end
      affine_5 <= affine_4;
    end
  end

  logic [Rows-1:0][PPC-1:0][LowW:0] low_6;
  logic [Rows-1:0][PPC-1:0][HighW-1:0] high_sum_6;
  logic [Rows-1:0][PPC-1:0][HighW-1:0] high_carry_6;
  logic affine_6;

  always_ff @(posedge clk) begin
    if (enable) begin
      for (int row = 0; row < Rows; row++) begin
        for (int lane = 0; lane < PPC; lane++) begin
          term_t sum;
          term_t carry;
          sum   = saved_5[row][lane].sum;
          carry = saved_5[row][lane].carry;
          low_6[row][lane] <= (LowW + 1)'(sum[LowW-1:0]) + (LowW + 1)'(carry[LowW-1:0]);
          high_sum_6[row][lane] <= sum[PERSP_W-1:LowW];
          high_carry_6[row][lane] <= carry[PERSP_W-1:LowW];
        end
      end
      affine_6 <= affine_5;
    end
  end

  term_t [Rows-1:0][PPC-1:0] value_7;
  logic affine_7;

  always_ff @(posedge clk) begin
    if (enable) begin
      for (int row = 0; row < Rows; row++) begin
        for (int lane = 0; lane < PPC; lane++) begin
          value_7[row][lane] <= {
            high_sum_6[row][lane] + high_carry_6[row][lane] + HighW'(low_6[row][lane][LowW]),
            low_6[row][lane][LowW-1:0]
          };
        end
      end
      affine_7 <= affine_6;
    end
  end

  // Divide
  for (genvar lane = 0; lane < PPC; lane++) begin : g_lane
    afl_geom_persp_lane u_lane (
        .clk    (clk),
        .enable (enable),
        .affine (affine_7),
        .u      (value_7[0][lane]),
        .v      (value_7[1][lane]),
        .w      (value_7[2][lane]),
        .pu     (pu[lane]),
        .pv     (pv[lane]),
        .invalid(invalid[lane])
    );
  end

endmodule
