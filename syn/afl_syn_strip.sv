// Strip path of the resampler (horizontal stage into the ring), synthesized alone
module afl_syn_strip
  import afl_pkg::*;
  import afl_src_pkg::*;
  import afl_rsmp_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           segment_valid,
    output logic                           segment_ready,
    input  afl_src_pixel_t [FP_PIXELS-1:0] segment,
    input  logic                           plan_valid,
    output logic                           plan_ready,
    input  strip_plan_t                    plan,
    input  strip_special_t                 beat_special,
    input  logic                           item_valid,
    output logic                           item_ready,
    input  strip_item_t                    item,
    output logic                           quad_valid,
    input  logic                           quad_ready,
    output afl_src_quad_t                  quad,
    output afl_fp16_warn_t                 warn
);

  logic beat_valid;
  logic beat_ready;
  strip_beat_t beat;

  afl_rsmp_horiz u_horiz (
      .clk          (clk),
      .rst_n        (rst_n),
      .segment_valid(segment_valid),
      .segment_ready(segment_ready),
      .segment      (segment),
      .plan_valid   (plan_valid),
      .plan_ready   (plan_ready),
      .plan         (plan),
      .beat_valid   (beat_valid),
      .beat_ready   (beat_ready),
      .beat         (beat)
  );

  afl_rsmp_strip u_strip (
      .clk         (clk),
      .rst_n       (rst_n),
      .beat_valid  (beat_valid),
      .beat_ready  (beat_ready),
      .beat        (beat),
      .beat_special(beat_special),
      .item_valid  (item_valid),
      .item_ready  (item_ready),
      .item        (item),
      .quad_valid  (quad_valid),
      .quad_ready  (quad_ready),
      .quad        (quad),
      .warn        (warn)
  );

endmodule
