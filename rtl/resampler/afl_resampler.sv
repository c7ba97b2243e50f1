// Resampler. Footprint requests go to the footprint pipeline, where the
// setup stages pick coefficients and cut a tap block per lane and one filter
// per lane and component turns it into a 20-bit component; a quad leaves
// after its last request, and the pipeline moves as one. Segment records go
// through the record expander to the strip path, whose quads come from the
// destination item stream. The output takes each pass's quads from the path
// that a small pass-order FIFO names, filled from the item stream, through a
// skid buffer, so that the port leaves a register.
module afl_resampler
  import afl_pkg::*;
  import afl_src_pkg::*;
  import afl_rsmp_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          afl_cfg_if.unit      cfg,
          afl_stream_if.sink   comp_in,
          afl_stream_if.sink   strip_in,
          afl_stream_if.source quad_out,
          afl_tbl_wr_if.sink   tbl,

    output afl_fp16_warn_t strip_warn
);

  localparam int unsigned BlockStages = 19;
  localparam int unsigned VerticalCoefStages = 9;
  localparam int unsigned Comps = 4;
  localparam int unsigned ColorComps = 3;
  localparam int unsigned OrderDepth = 8;
  localparam int unsigned OrderCountW = $clog2(OrderDepth + 1);

  // Stream ends, also seen by the bound checker
  logic comp_in_valid;
  logic comp_in_ready;
  afl_fp_comp_t comp_in_data;
  logic strip_in_valid;
  logic strip_in_ready;
  afl_strip_item_t strip_in_data;
  logic quad_out_valid;
  logic quad_out_ready;
  afl_src_quad_t quad_out_data;

  assign comp_in_valid  = comp_in.valid;
  assign comp_in_data   = comp_in.data;
  assign comp_in.ready  = comp_in_ready;
  assign strip_in_valid = strip_in.valid;
  assign strip_in_data  = strip_in.data;
  assign strip_in.ready = strip_in_ready;
  assign quad_out.valid = quad_out_valid;
  assign quad_out.data  = quad_out_data;
  assign quad_out_ready = quad_out.ready;

  logic enable;

  // Job configuration, registered where it enters, as the input colour unit
  // does. The unit sees each job one clock late, which no request notices,
  // because the configuration holds still for the whole job and its first
  // request comes long after the start. Synthesis keeps only the fields
  // that the unit reads.
  afl_cfg_if cfg_q (.clk(clk));

  always_ff @(posedge clk) begin
    cfg_q.cfg        <= cfg.cfg;
    cfg_q.surface_id <= cfg.surface_id;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_q.job_start  <= 1'b0;
      cfg_q.job_active <= 1'b0;
      cfg_q.stop       <= 1'b0;
    end else begin
      cfg_q.job_start  <= cfg.job_start;
      cfg_q.job_active <= cfg.job_active;
      cfg_q.stop       <= cfg.stop;
    end
  end

  // Component input, split by the record's strip bit
  logic in_s_valid;
  logic in_s_ready;
  afl_fp_comp_t in_s;
  logic in_s_strip;
  logic expand_ready;
  logic foot_in_valid;
  afl_fp_comp_t foot_in;

  afl_skid #(
      .WIDTH($bits(afl_fp_comp_t))
  ) u_in_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (comp_in_valid),
      .in_ready (comp_in_ready),
      .in_data  (comp_in_data),
      .out_valid(in_s_valid),
      .out_ready(in_s_ready),
      .out_data (in_s)
  );

  assign in_s_strip = in_s.rec[FP_REC_W-1];
  assign in_s_ready = in_s_strip ? expand_ready : enable;
  assign foot_in_valid = in_s_valid && !in_s_strip;
  assign foot_in = in_s;

  // Setup
  logic valid_s;
  // The record's padding and most of the plan are not read here
  /* verilator lint_off UNUSEDSIGNAL */
  filter_slot_t slot_s;
  afl_conv_cfg_t conv_cfg_s;
  /* verilator lint_on UNUSEDSIGNAL */

  afl_rsmp_setup u_setup (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (enable),
      .cfg         (cfg_q),
      .tbl         (tbl),
      .in_valid    (foot_in_valid),
      .in          (foot_in),
      .out_valid   (valid_s),
      .out_slot    (slot_s),
      .out_conv_cfg(conv_cfg_s)
  );

  // Lane filters
  afl_src_pixel_t [PPC-1:0] filtered;

  for (genvar lane = 0; lane < PPC; lane++) begin : g_lane
    coef_t [BLOCK-1:0] coef_v_late;

    afl_delay #(
        .WIDTH($bits(coef_v_late)),
        .DEPTH(VerticalCoefStages)
    ) u_coef_v (
        .clk     (clk),
        .enable  (enable),
        .in_data (slot_s.coef_v[lane]),
        .out_data(coef_v_late)
    );

    for (genvar comp = 0; comp < Comps; comp++) begin : g_comp
      afl_comp_t [BLOCK-1:0][BLOCK-1:0] tap;

      always_comb begin
        for (int row = 0; row < BLOCK; row++) begin
          for (int col = 0; col < BLOCK; col++) begin
            tap[row][col] = slot_s.block[lane][row][col][comp];
          end
        end
      end

      afl_rsmp_block u_block (
          .clk         (clk),
          .enable      (enable),
          .tap         (tap),
          .coef_h      (slot_s.coef_h[lane]),
          .coef_v_late (coef_v_late),
          .fp16        (slot_s.fp16),
          .conv        (slot_s.conv),
          .one_x       (slot_s.one_x[lane]),
          .one_y       (slot_s.one_y[lane]),
          .bypass      (slot_s.bypass),
          .near_row    (slot_s.near_row[lane]),
          .near_col    (slot_s.near_col[lane]),
          .adjust      (conv_cfg_s.adjust_factor),
          .log2_sum    (conv_cfg_s.log2_coeff_sum),
          .edge_enhance(comp < ColorComps && conv_cfg_s.edge_enhance_en[comp%ColorComps]),
          .thresh_low  (conv_cfg_s.thresh_low),
          .thresh_high (conv_cfg_s.thresh_high),
          .clamp_unit  (slot_s.clamp_unit),
          .result      (filtered[lane][comp])
      );
    end
  end

  // Request record alongside the filters
  afl_src_dest_t dest_f;
  logic nofetch_f;
  logic [PPC-1:0] part_lanes_f;
  logic part_last_f;
  logic [BlockStages-1:0] valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (enable) begin
      valid_q <= {valid_q[BlockStages-2:0], valid_s};
    end
  end

  afl_delay #(
      .WIDTH($bits(afl_src_dest_t) + PPC + 2),
      .DEPTH(BlockStages)
  ) u_record (
      .clk     (clk),
      .enable  (enable),
      .in_data ({slot_s.rec.dest, slot_s.lanes, slot_s.rec.plan.part_last, slot_s.nofetch}),
      .out_data({dest_f, part_lanes_f, part_last_f, nofetch_f})
  );

  // Quad assembly: a split quad gathers its lanes over its requests
  logic valid_f;
  afl_src_pixel_t [PPC-1:0] held_q;
  afl_src_pixel_t [PPC-1:0] gathered;
  logic quad_valid;
  logic quad_ready;
  afl_src_quad_t quad;

  assign valid_f = valid_q[BlockStages-1];

  always_comb begin
    for (int lane = 0; lane < PPC; lane++) begin
      gathered[lane] = part_lanes_f[lane] ? filtered[lane] : held_q[lane];
    end
  end

  // Lanes that no request of a quad serves leave as zero
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
    end else if (enable && valid_f) begin
      held_q <= part_last_f ? '0 : gathered;
    end
  end

  assign quad_valid = valid_f && part_last_f;
  assign quad.pixel = nofetch_f ? '0 : gathered;
  assign quad.quad  = dest_unpack(dest_f);
  assign enable     = !quad_valid || quad_ready;

  // Footprint quads
  logic foot_valid;
  logic foot_ready;
  afl_src_quad_t foot_quad;

  afl_skid #(
      .WIDTH($bits(afl_src_quad_t))
  ) u_out_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (quad_valid),
      .in_ready (quad_ready),
      .in_data  (quad),
      .out_valid(foot_valid),
      .out_ready(foot_ready),
      .out_data (foot_quad)
  );

  // Strip path
  logic segment_valid;
  logic segment_ready;
  afl_src_pixel_t [FP_PIXELS-1:0] segment;
  logic plan_valid;
  logic plan_ready;
  strip_phase_plan_t plan;
  logic strip_item_valid;
  logic strip_item_ready;
  logic strip_valid;
  logic strip_ready;
  afl_src_quad_t strip_quad;

  afl_rsmp_expand u_expand (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg_q),
      .rec_valid    (in_s_valid && in_s_strip),
      .rec_ready    (expand_ready),
      .rec          (in_s),
      .segment_valid(segment_valid),
      .segment_ready(segment_ready),
      .segment      (segment),
      .plan_valid   (plan_valid),
      .plan_ready   (plan_ready),
      .plan         (plan)
  );

  // Items: markers and the first item of a strip pass enter the pass order
  logic item_s_valid;
  logic item_s_ready;
  afl_strip_item_t item_s;
  logic pass_first_q;
  logic order_push;
  logic order_push_ready;
  logic order_valid;
  logic order_strip;
  logic order_pop;
  // Observed by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [OrderCountW-1:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */

  afl_skid #(
      .WIDTH($bits(afl_strip_item_t))
  ) u_item_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (strip_in_valid),
      .in_ready (strip_in_ready),
      .in_data  (strip_in_data),
      .out_valid(item_s_valid),
      .out_ready(item_s_ready),
      .out_data (item_s)
  );

  assign strip_item_valid = item_s_valid && !item_s.foot && (!pass_first_q || order_push_ready);
  assign order_push = item_s_valid && order_push_ready
      && (item_s.foot || (pass_first_q && strip_item_ready));
  assign item_s_ready = item_s.foot ? order_push_ready
      : strip_item_ready && (!pass_first_q || order_push_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_first_q <= 1'b1;
    end else if (strip_item_valid && strip_item_ready) begin
      pass_first_q <= item_s.pass_last;
    end
  end

  afl_fifo #(
      .WIDTH(1),
      .DEPTH(OrderDepth)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (order_push),
      .in_ready (order_push_ready),
      .in_data  (!item_s.foot),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data (order_strip),
      .count    (order_count)
  );

  afl_rsmp_strip_path u_strip_path (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg_q),
      .tbl          (tbl),
      .segment_valid(segment_valid),
      .segment_ready(segment_ready),
      .segment      (segment),
      .plan_valid   (plan_valid),
      .plan_ready   (plan_ready),
      .plan         (plan),
      .item_valid   (strip_item_valid),
      .item_ready   (strip_item_ready),
      .item         (item_s),
      .quad_valid   (strip_valid),
      .quad_ready   (strip_ready),
      .quad         (strip_quad),
      .warn         (strip_warn)
  );

  // Merge: the head pass's path until its pass_end quad, registered before
  // the port
  logic merge_valid;
  logic merge_ready;
  afl_src_quad_t merge_quad;

  assign merge_valid = order_valid && (order_strip ? strip_valid : foot_valid);
  assign merge_quad = order_strip ? strip_quad : foot_quad;
  assign strip_ready = order_valid && order_strip && merge_ready;
  assign foot_ready = order_valid && !order_strip && merge_ready;
  assign order_pop = merge_valid && merge_ready && merge_quad.quad.pass_end;

  afl_skid #(
      .WIDTH($bits(afl_src_quad_t))
  ) u_merge_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (merge_valid),
      .in_ready (merge_ready),
      .in_data  (merge_quad),
      .out_valid(quad_out_valid),
      .out_ready(quad_out_ready),
      .out_data (quad_out_data)
  );

endmodule
