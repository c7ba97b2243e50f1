// Per-pass setup of the geometry engine. It turns a pass and its slot's
// scale configuration into walk bounds, the source position of the first
// quad and the position increments per lane, quad and row, so the walker only
// adds. The one multiply per pass (offset times step) is split over two stages.
module afl_geom_setup
  import afl_pkg::*;
  import afl_src_pkg::*;
  import afl_geom_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
          afl_cfg_if.unit cfg,

    input  logic      pass_valid,
    output logic      pass_ready,
    input  afl_pass_t pass,

    output logic          ctx_valid,
    input  logic          ctx_ready,
    output afl_geom_ctx_t ctx
);

  localparam int unsigned Stages = 5;
  localparam int unsigned OffsetW = COORD_W + 1;
  localparam int unsigned StepW = 19;
  localparam int unsigned StepLoW = 10;
  localparam int unsigned StepHiW = StepW - StepLoW;
  localparam int unsigned ProdLoW = OffsetW + StepLoW + 1;
  localparam int unsigned ProdHiW = OffsetW + StepHiW + 1;
  localparam logic [COORD_W-1:0] QuadMask = ~COORD_W'(PPC - 1);
  localparam afl_pos_t UnitStep = afl_pos_t'(32'h0001_0000);

  logic [Stages-1:0] valid_q;
  logic enable;

  assign enable = !valid_q[Stages-1] || ctx_ready;
  assign pass_ready = enable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (enable) begin
      valid_q <= {valid_q[Stages-2:0], pass_valid};
    end
  end

  // Stage 0: pass and slot fields
  afl_pass_t pass_0;
  logic flip_x_0;
  logic flip_y_0;
  logic transpose_0;
  afl_rect16_t dst_0;
  logic [31:0] src_left_0;
  logic [31:0] src_top_0;
  logic [StepW-1:0] step_x_0;
  logic [StepW-1:0] step_y_0;

  always_ff @(posedge clk) begin
    if (enable) begin
      pass_0 <= pass;
      flip_x_0 <= cfg.cfg.slot[pass.slot].ctrl.flip_x;
      flip_y_0 <= cfg.cfg.slot[pass.slot].ctrl.flip_y;
      transpose_0 <= cfg.cfg.slot[pass.slot].ctrl.transpose;
      dst_0 <= cfg.cfg.slot[pass.slot].dst_rect;
      src_left_0 <= cfg.cfg.slot[pass.slot].src_rect.left;
      src_top_0 <= cfg.cfg.slot[pass.slot].src_rect.top;
      step_x_0 <= cfg.cfg.slot[pass.slot].step_x[StepW-1:0];
      step_y_0 <= cfg.cfg.slot[pass.slot].step_y[StepW-1:0];
    end
  end

  // Stage 1: walk bounds and destination offsets of the first quad
  afl_box_t   box_0;
  afl_coord_t qx_first_0;
  afl_coord_t along_x_0;
  afl_coord_t along_y_0;

  assign box_0 = pass_0.background ? pass_0.tile_box : pass_0.pass_box;
  assign qx_first_0 = box_0.x0 & QuadMask;
  assign along_x_0 = transpose_0 ? box_0.y0 : qx_first_0;
  assign along_y_0 = transpose_0 ? qx_first_0 : box_0.y0;

  afl_pass_t pass_1;
  logic transpose_1;
  afl_coord_t qx_first_1;
  afl_coord_t qx_last_1;
  afl_coord_t y_last_1;
  logic signed [OffsetW-1:0] offset_x_1;
  logic signed [OffsetW-1:0] offset_y_1;
  afl_pos_t half_x_1;
  afl_pos_t half_y_1;
  afl_pos_t inc_x_1;
  afl_pos_t inc_y_1;
  logic [31:0] src_left_1;
  logic [31:0] src_top_1;
  logic [StepW-1:0] step_x_1;
  logic [StepW-1:0] step_y_1;

  always_ff @(posedge clk) begin
    if (enable) begin
      pass_1 <= pass_0;
      transpose_1 <= transpose_0;
      qx_first_1 <= qx_first_0;
      qx_last_1 <= pass_0.background ? qx_first_0 : (box_0.x1 - 1'b1) & QuadMask;
      y_last_1 <= pass_0.background ? box_0.y0 : box_0.y1 - 1'b1;

      // Source X offset d, flipped as end - 1 - coordinate
      if (flip_x_0) begin
        offset_x_1 <= $signed({1'b0, transpose_0 ? dst_0.bottom : dst_0.right}) +
            $signed({1'b1, ~along_x_0});
      end else begin
        offset_x_1 <= $signed({1'b0, along_x_0}) -
            $signed({1'b0, transpose_0 ? dst_0.top : dst_0.left});
      end
      if (flip_y_0) begin
        offset_y_1 <= $signed({1'b0, transpose_0 ? dst_0.right : dst_0.bottom}) +
            $signed({1'b1, ~along_y_0});
      end else begin
        offset_y_1 <= $signed({1'b0, along_y_0}) -
            $signed({1'b0, transpose_0 ? dst_0.left : dst_0.top});
      end

      half_x_1 <= (afl_pos_t'(step_x_0) - UnitStep) >>> 1;
      half_y_1 <= (afl_pos_t'(step_y_0) - UnitStep) >>> 1;
      inc_x_1 <= flip_x_0 ? -afl_pos_t'(step_x_0) : afl_pos_t'(step_x_0);
      inc_y_1 <= flip_y_0 ? -afl_pos_t'(step_y_0) : afl_pos_t'(step_y_0);
      src_left_1 <= src_left_0;
      src_top_1 <= src_top_0;
      step_x_1 <= step_x_0;
      step_y_1 <= step_y_0;
    end
  end

  // Stage 2: partial products and increments
  afl_pass_t pass_2;
  afl_coord_t qx_first_2;
  afl_coord_t qx_last_2;
  afl_coord_t y_last_2;
  logic signed [ProdLoW-1:0] prod_x_lo_2;
  logic signed [ProdHiW-1:0] prod_x_hi_2;
  logic signed [ProdLoW-1:0] prod_y_lo_2;
  logic signed [ProdHiW-1:0] prod_y_hi_2;
  logic [31:0] src_left_2;
  logic [31:0] src_top_2;
  afl_pos_t half_x_2;
  afl_pos_t half_y_2;
  afl_pos_t quad_dx_2;
  afl_pos_t quad_dy_2;
  afl_pos_t row_dx_2;
  afl_pos_t row_dy_2;
  afl_pos_t [PPC-1:0] lane_dx_2;
  afl_pos_t [PPC-1:0] lane_dy_2;

  always_ff @(posedge clk) begin
    if (enable) begin
      pass_2 <= pass_1;
      qx_first_2 <= qx_first_1;
      qx_last_2 <= qx_last_1;
      y_last_2 <= y_last_1;
      prod_x_lo_2 <= ProdLoW'(offset_x_1) * ProdLoW'($signed({1'b0, step_x_1[StepLoW-1:0]}));
      prod_x_hi_2 <= ProdHiW'(offset_x_1) * ProdHiW'($signed({1'b0, step_x_1[StepW-1:StepLoW]}));
      prod_y_lo_2 <= ProdLoW'(offset_y_1) * ProdLoW'($signed({1'b0, step_y_1[StepLoW-1:0]}));
      prod_y_hi_2 <= ProdHiW'(offset_y_1) * ProdHiW'($signed({1'b0, step_y_1[StepW-1:StepLoW]}));
      // The base add waits a stage, which the product halves leave no room for
      src_left_2 <= src_left_1;
      src_top_2 <= src_top_1;
      half_x_2 <= half_x_1;
      half_y_2 <= half_y_1;
      quad_dx_2 <= transpose_1 ? '0 : inc_x_1 <<< PPC_W;
      quad_dy_2 <= transpose_1 ? inc_y_1 <<< PPC_W : '0;
      row_dx_2 <= transpose_1 ? inc_x_1 : '0;
      row_dy_2 <= transpose_1 ? '0 : inc_y_1;
    end
  end

  // Lane offsets, lane times the lane increment (at most one add for PPC <= 4)
  for (genvar lane = 0; lane < PPC; lane++) begin : g_lane
    localparam logic [1:0] LaneIndex = 2'(lane);
    afl_pos_t lane_x;
    afl_pos_t lane_y;
    assign lane_x = (LaneIndex[0] ? inc_x_1 : '0) + (LaneIndex[1] ? inc_x_1 <<< 1 : '0);
    assign lane_y = (LaneIndex[0] ? inc_y_1 : '0) + (LaneIndex[1] ? inc_y_1 <<< 1 : '0);
    always_ff @(posedge clk) begin
      if (enable) begin
        lane_dx_2[lane] <= transpose_1 ? '0 : lane_x;
        lane_dy_2[lane] <= transpose_1 ? lane_y : '0;
      end
    end
  end

  // Stage 3: products and base positions
  afl_pass_t pass_3;
  afl_coord_t qx_first_3;
  afl_coord_t qx_last_3;
  afl_coord_t y_last_3;
  afl_pos_t base_x_3;
  afl_pos_t base_y_3;
  afl_pos_t prod_x_3;
  afl_pos_t prod_y_3;
  afl_pos_t quad_dx_3;
  afl_pos_t quad_dy_3;
  afl_pos_t row_dx_3;
  afl_pos_t row_dy_3;
  afl_pos_t [PPC-1:0] lane_dx_3;
  afl_pos_t [PPC-1:0] lane_dy_3;

  always_ff @(posedge clk) begin
    if (enable) begin
      pass_3 <= pass_2;
      qx_first_3 <= qx_first_2;
      qx_last_3 <= qx_last_2;
      y_last_3 <= y_last_2;
      base_x_3 <= afl_pos_t'(src_left_2) + half_x_2;
      base_y_3 <= afl_pos_t'(src_top_2) + half_y_2;
      prod_x_3 <= afl_pos_t'(prod_x_lo_2) + (afl_pos_t'(prod_x_hi_2) <<< StepLoW);
      prod_y_3 <= afl_pos_t'(prod_y_lo_2) + (afl_pos_t'(prod_y_hi_2) <<< StepLoW);
      quad_dx_3 <= quad_dx_2;
      quad_dy_3 <= quad_dy_2;
      row_dx_3 <= row_dx_2;
      row_dy_3 <= row_dy_2;
      lane_dx_3 <= lane_dx_2;
      lane_dy_3 <= lane_dy_2;
    end
  end

  // Stage 4: first position
  always_ff @(posedge clk) begin
    if (enable) begin
      ctx.pass <= pass_3;
      ctx.qx_first <= qx_first_3;
      ctx.qx_last <= qx_last_3;
      ctx.y_last <= y_last_3;
      ctx.pos_x <= base_x_3 + prod_x_3;
      ctx.pos_y <= base_y_3 + prod_y_3;
      ctx.quad_dx <= quad_dx_3;
      ctx.quad_dy <= quad_dy_3;
      ctx.row_dx <= row_dx_3;
      ctx.row_dy <= row_dy_3;
      ctx.lane_dx <= lane_dx_3;
      ctx.lane_dy <= lane_dy_3;
    end
  end

  assign ctx_valid = valid_q[Stages-1];

endmodule
