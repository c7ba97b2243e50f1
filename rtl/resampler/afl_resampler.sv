// Resampler. Each footprint request brings, for the lanes it serves, a tap
// block per lane; the setup stages pick coefficients and cut the blocks, and
// one filter per lane and component turns each block into a 20-bit component.
// 10-tap filters take a wide pair of requests or two row groups per lane. A
// quad leaves after its last request. The pipeline moves as one: every stage
// advances when the output skid buffer has room.
module afl_resampler
  import afl_pkg::*;
  import afl_src_pkg::*;
  import afl_rsmp_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          afl_cfg_if.unit      cfg,
          afl_stream_if.sink   comp_in,
          afl_stream_if.source quad_out,
          afl_tbl_wr_if.sink   tbl
);

  localparam int unsigned BlockStages = 19;
  localparam int unsigned VerticalCoefStages = 9;
  localparam int unsigned Comps = 4;
  localparam int unsigned ColorComps = 3;

  // Stream ends, also seen by the bound checker
  logic comp_in_valid;
  logic comp_in_ready;
  afl_fp_comp_t comp_in_data;
  logic quad_out_valid;
  logic quad_out_ready;
  afl_src_quad_t quad_out_data;

  assign comp_in_valid  = comp_in.valid;
  assign comp_in_data   = comp_in.data;
  assign comp_in.ready  = comp_in_ready;
  assign quad_out.valid = quad_out_valid;
  assign quad_out.data  = quad_out_data;
  assign quad_out_ready = quad_out.ready;

  logic enable;
  logic hold;

  // Component input
  logic item_valid;
  afl_fp_comp_t item;

  afl_skid #(
      .WIDTH($bits(afl_fp_comp_t))
  ) u_in_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (comp_in_valid),
      .in_ready (comp_in_ready),
      .in_data  (comp_in_data),
      .out_valid(item_valid),
      .out_ready(enable && !hold),
      .out_data (item)
  );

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
      .cfg         (cfg),
      .tbl         (tbl),
      .in_valid    (item_valid),
      .in          (item),
      .in_hold     (hold),
      .out_valid   (valid_s),
      .out_slot    (slot_s),
      .out_conv_cfg(conv_cfg_s)
  );

  // Lane filters
  afl_src_pixel_t [PPC-1:0] filtered;

  for (genvar lane = 0; lane < PPC; lane++) begin : g_lane
    coef_t [LONG_TAPS-1:0] coef_v_late;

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
          .wide_lead   (slot_s.wide_lead),
          .wide_join   (slot_s.wide_join),
          .long_y      (slot_s.long_y),
          .keep        (slot_s.keep[lane]),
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

  // Quad output
  afl_skid #(
      .WIDTH($bits(afl_src_quad_t))
  ) u_out_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (quad_valid),
      .in_ready (quad_ready),
      .in_data  (quad),
      .out_valid(quad_out_valid),
      .out_ready(quad_out_ready),
      .out_data (quad_out_data)
  );

endmodule
