// Input color pipeline: per-slot color stages ending in FP16 RGBA
//
// Every quad passes all stages in order, each stage enabled or bypassed by its
// slot's settings with the same latency either way, so the pipeline is a
// fixed-length chain under one clock enable. The enable is the output
// buffer's ready, which is also the input's ready. Fixed-point codes become
// FP16 at the end, and FP16 sources pass unchanged.
module afl_in_color (
    input logic                  clk,
    input logic                  rst_n,
          afl_cfg_if.unit        cfg,
          afl_stream_if.sink     quad_in,
          afl_stream_if.source   quad_out,
          afl_tbl_wr_if.sink     tbl,
          afl_status_if.in_color status
);
  import afl_pkg::*;

  localparam int unsigned Stages = 9;

  // Stage order and enables
  typedef enum int unsigned {
    STAGE_YUV_TO_RGB = 0,
    STAGE_EOTF       = 1,
    STAGE_RGB_TO_LMS = 2,
    STAGE_PQ         = 3,
    STAGE_TO_ICTCP   = 4,
    STAGE_TONE       = 5,
    STAGE_TO_LMS     = 6,
    STAGE_INVERSE_PQ = 7,
    STAGE_TO_RGB     = 8
  } stage_e;

  typedef struct packed {
    afl_quad_t         quad;
    logic [Stages-1:0] enable;
    logic              fp16_source;
  } side_t;

  localparam int unsigned SideWidth = $bits(side_t);

  logic advance;
  logic [Stages:0] stage_valid;
  side_t [Stages:0] stage_side;
  afl_pixel_t [Stages:0][PPC-1:0] stage_pixel;

  // Input: the slot's stage enables
  afl_src_quad_t in_item;
  afl_pixel_t [PPC-1:0] in_pixel;
  // Only the stage enables are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  afl_slot_ctrl_t in_ctrl;
  /* verilator lint_on UNUSEDSIGNAL */
  side_t in_side;

  assign quad_in.ready = advance;
  assign in_item = quad_in.data;
  assign in_ctrl = cfg.cfg.slot[in_item.quad.slot].ctrl;

  always_comb begin
    in_side.quad = in_item.quad;
    in_side.enable[STAGE_YUV_TO_RGB] = in_ctrl.fmt_mat_en;
    in_side.enable[STAGE_EOTF] = in_ctrl.eotf_en;
    in_side.enable[STAGE_RGB_TO_LMS] = in_ctrl.fitp_csc0_en;
    in_side.enable[STAGE_PQ] = in_ctrl.fitp_lut_en;
    in_side.enable[STAGE_TO_ICTCP] = in_ctrl.fitp_csc1_en;
    in_side.enable[STAGE_TONE] = in_ctrl.tone_map_en;
    in_side.enable[STAGE_TO_LMS] = in_ctrl.bitp_csc0_en;
    in_side.enable[STAGE_INVERSE_PQ] = in_ctrl.bitp_lut_en;
    in_side.enable[STAGE_TO_RGB] = in_ctrl.bitp_csc1_en;
    in_side.fp16_source = cfg.cfg.slot[in_item.quad.slot].fmt.pixel_format == FMT_FP16_RGBA;
    for (int lane = 0; lane < PPC; lane++) begin
      in_pixel[lane] = src_pixel_narrow(in_item.pixel[lane], in_side.fp16_source);
    end
  end

  afl_in_color_delay #(
      .WIDTH  (SideWidth + $bits(afl_pixel_t) * PPC),
      .LATENCY(1)
  ) u_input (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (advance),
      .in_valid (quad_in.valid),
      .in_data  ({in_side, in_pixel}),
      .out_valid(stage_valid[0]),
      .out_data ({stage_side[0], stage_pixel[0]})
  );

  // Forward path
  afl_in_color_matrix #(
      .SIDE_W(SideWidth)
  ) u_yuv_to_rgb (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (advance),
      .enable   (stage_side[STAGE_YUV_TO_RGB].enable[STAGE_YUV_TO_RGB]),
      .matrix   (cfg.cfg.slot[stage_side[STAGE_YUV_TO_RGB].quad.slot].fmt_mat),
      .in_valid (stage_valid[STAGE_YUV_TO_RGB]),
      .in_side  (stage_side[STAGE_YUV_TO_RGB]),
      .in_pixel (stage_pixel[STAGE_YUV_TO_RGB]),
      .out_valid(stage_valid[STAGE_YUV_TO_RGB+1]),
      .out_side (stage_side[STAGE_YUV_TO_RGB+1]),
      .out_pixel(stage_pixel[STAGE_YUV_TO_RGB+1])
  );

  afl_in_color_lut #(
      .SIDE_W(SideWidth)
  ) u_eotf (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (advance),
      .enable   (stage_side[STAGE_EOTF].enable[STAGE_EOTF]),
      .table_id (TABLE_EOTF),
      .in_valid (stage_valid[STAGE_EOTF]),
      .in_side  (stage_side[STAGE_EOTF]),
      .in_pixel (stage_pixel[STAGE_EOTF]),
      .out_valid(stage_valid[STAGE_EOTF+1]),
      .out_side (stage_side[STAGE_EOTF+1]),
      .out_pixel(stage_pixel[STAGE_EOTF+1])
  );

  afl_in_color_matrix #(
      .SIDE_W(SideWidth)
  ) u_rgb_to_lms (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (advance),
      .enable   (stage_side[STAGE_RGB_TO_LMS].enable[STAGE_RGB_TO_LMS]),
      .matrix   (cfg.cfg.slot[stage_side[STAGE_RGB_TO_LMS].quad.slot].fitp_csc0),
      .in_valid (stage_valid[STAGE_RGB_TO_LMS]),
      .in_side  (stage_side[STAGE_RGB_TO_LMS]),
      .in_pixel (stage_pixel[STAGE_RGB_TO_LMS]),
      .out_valid(stage_valid[STAGE_RGB_TO_LMS+1]),
      .out_side (stage_side[STAGE_RGB_TO_LMS+1]),
      .out_pixel(stage_pixel[STAGE_RGB_TO_LMS+1])
  );

  afl_in_color_lut #(
      .SIDE_W(SideWidth)
  ) u_pq (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (advance),
      .enable   (stage_side[STAGE_PQ].enable[STAGE_PQ]),
      .table_id (TABLE_FITP),
      .in_valid (stage_valid[STAGE_PQ]),
      .in_side  (stage_side[STAGE_PQ]),
      .in_pixel (stage_pixel[STAGE_PQ]),
      .out_valid(stage_valid[STAGE_PQ+1]),
      .out_side (stage_side[STAGE_PQ+1]),
      .out_pixel(stage_pixel[STAGE_PQ+1])
  );

  afl_in_color_matrix #(
      .SIDE_W(SideWidth)
  ) u_to_ictcp (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (advance),
      .enable   (stage_side[STAGE_TO_ICTCP].enable[STAGE_TO_ICTCP]),
      .matrix   (cfg.cfg.slot[stage_side[STAGE_TO_ICTCP].quad.slot].fitp_csc1),
      .in_valid (stage_valid[STAGE_TO_ICTCP]),
      .in_side  (stage_side[STAGE_TO_ICTCP]),
      .in_pixel (stage_pixel[STAGE_TO_ICTCP]),
      .out_valid(stage_valid[STAGE_TO_ICTCP+1]),
      .out_side (stage_side[STAGE_TO_ICTCP+1]),
      .out_pixel(stage_pixel[STAGE_TO_ICTCP+1])
  );

  afl_in_color_tone #(
      .SIDE_W(SideWidth)
  ) u_tone (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (advance),
      .enable   (stage_side[STAGE_TONE].enable[STAGE_TONE]),
      .tone     (cfg.cfg.slot[stage_side[STAGE_TONE].quad.slot].tm),
      .in_valid (stage_valid[STAGE_TONE]),
      .in_side  (stage_side[STAGE_TONE]),
      .in_pixel (stage_pixel[STAGE_TONE]),
      .out_valid(stage_valid[STAGE_TONE+1]),
      .out_side (stage_side[STAGE_TONE+1]),
      .out_pixel(stage_pixel[STAGE_TONE+1])
  );

  // Inverse path
  afl_in_color_matrix #(
      .SIDE_W(SideWidth)
  ) u_to_lms (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (advance),
      .enable   (stage_side[STAGE_TO_LMS].enable[STAGE_TO_LMS]),
      .matrix   (cfg.cfg.slot[stage_side[STAGE_TO_LMS].quad.slot].bitp_csc0),
      .in_valid (stage_valid[STAGE_TO_LMS]),
      .in_side  (stage_side[STAGE_TO_LMS]),
      .in_pixel (stage_pixel[STAGE_TO_LMS]),
      .out_valid(stage_valid[STAGE_TO_LMS+1]),
      .out_side (stage_side[STAGE_TO_LMS+1]),
      .out_pixel(stage_pixel[STAGE_TO_LMS+1])
  );

  afl_in_color_lut #(
      .SIDE_W(SideWidth)
  ) u_inverse_pq (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (advance),
      .enable   (stage_side[STAGE_INVERSE_PQ].enable[STAGE_INVERSE_PQ]),
      .table_id (TABLE_BITP),
      .in_valid (stage_valid[STAGE_INVERSE_PQ]),
      .in_side  (stage_side[STAGE_INVERSE_PQ]),
      .in_pixel (stage_pixel[STAGE_INVERSE_PQ]),
      .out_valid(stage_valid[STAGE_INVERSE_PQ+1]),
      .out_side (stage_side[STAGE_INVERSE_PQ+1]),
      .out_pixel(stage_pixel[STAGE_INVERSE_PQ+1])
  );

  afl_in_color_matrix #(
      .SIDE_W(SideWidth)
  ) u_to_rgb (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (advance),
      .enable   (stage_side[STAGE_TO_RGB].enable[STAGE_TO_RGB]),
      .matrix   (cfg.cfg.slot[stage_side[STAGE_TO_RGB].quad.slot].bitp_csc1),
      .in_valid (stage_valid[STAGE_TO_RGB]),
      .in_side  (stage_side[STAGE_TO_RGB]),
      .in_pixel (stage_pixel[STAGE_TO_RGB]),
      .out_valid(stage_valid[STAGE_TO_RGB+1]),
      .out_side (stage_side[STAGE_TO_RGB+1]),
      .out_pixel(stage_pixel[STAGE_TO_RGB+1])
  );

  // FP16 conversion
  logic out_valid;
  // Only the record is left at the output.
  /* verilator lint_off UNUSEDSIGNAL */
  side_t out_side;
  /* verilator lint_on UNUSEDSIGNAL */
  afl_pixel_t [PPC-1:0] out_pixel;

  afl_in_color_to_fp16 #(
      .SIDE_W(SideWidth)
  ) u_to_fp16 (
      .clk        (clk),
      .rst_n      (rst_n),
      .en         (advance),
      .fp16_source(stage_side[Stages].fp16_source),
      .in_valid   (stage_valid[Stages]),
      .in_side    (stage_side[Stages]),
      .in_pixel   (stage_pixel[Stages]),
      .out_valid  (out_valid),
      .out_side   (out_side),
      .out_pixel  (out_pixel)
  );

  // Output
  afl_quad_pix_t out_item;

  assign out_item.pixel = out_pixel;
  assign out_item.quad  = out_side.quad;

  afl_skid #(
      .WIDTH($bits(afl_quad_pix_t))
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_valid),
      .in_ready (advance),
      .in_data  (out_item),
      .out_valid(quad_out.valid),
      .out_ready(quad_out.ready),
      .out_data (quad_out.data)
  );

  // The color-space stages report no warning while they are bypassed.
  assign status.warn_fitp_csc0 = '0;
  assign status.warn_bitp_csc1 = '0;

endmodule
