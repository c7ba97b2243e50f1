// Strip path of the resampler: plans and quads come with phases, look up
// their coefficients in two clocks, and drive the horizontal stage, the
// ring and the vertical stage. The FP16 specials of a writing plan wait in
// a FIFO beside the horizontal stage and join its beat on the way out.
module afl_rsmp_strip_path
  import afl_pkg::*;
  import afl_src_pkg::*;
  import afl_rsmp_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          afl_cfg_if.unit    cfg,
          afl_tbl_wr_if.sink tbl,

    input  logic                           segment_valid,
    output logic                           segment_ready,
    input  afl_src_pixel_t [FP_PIXELS-1:0] segment,

    input  logic              plan_valid,
    output logic              plan_ready,
    input  strip_phase_plan_t plan,

    input  logic            item_valid,
    output logic            item_ready,
    input  afl_strip_item_t item,

    output logic          quad_valid,
    input  logic          quad_ready,
    output afl_src_quad_t quad,

    output afl_fp16_warn_t warn
);

  localparam int unsigned Lanes = 2 * PPC;
  localparam int unsigned LookupStages = 2;
  // Beats inside the horizontal stage: two in its plan skid buffer, twelve
  // in its pipeline and two in its output skid buffer
  localparam int unsigned SpecialDepth = 16;

  // Plan coefficients
  logic plan_enable;
  logic [LookupStages-1:0] plan_valid_q;
  strip_phase_plan_t [LookupStages-1:0] plan_q;
  coef_t [Lanes-1:0][LONG_TAPS-1:0] plan_coef;
  logic coef_plan_valid;
  logic coef_plan_ready;
  strip_plan_t coef_plan;

  assign plan_enable = !plan_valid_q[LookupStages-1] || coef_plan_ready;
  assign plan_ready  = plan_enable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plan_valid_q <= '0;
    end else if (plan_enable) begin
      plan_valid_q <= {plan_valid_q[LookupStages-2:0], plan_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (plan_enable) begin
      plan_q <= {plan_q[LookupStages-2:0], plan};
    end
  end

  afl_rsmp_phase_coef #(
      .PORTS(Lanes)
  ) u_plan_coef (
      .clk     (clk),
      .enable  (plan_enable),
      .cfg     (cfg),
      .tbl     (tbl),
      .slot    (plan.slot),
      .vertical('0),
      .phase   (plan.phase),
      .coef    (plan_coef)
  );

  always_comb begin
    // The phases and the slot are spent on the lookup, and the specials
    // take the FIFO
    /* verilator lint_off UNUSEDSIGNAL */
    strip_phase_plan_t late;
    /* verilator lint_on UNUSEDSIGNAL */
    late = plan_q[LookupStages-1];
    coef_plan.take = late.take;
    coef_plan.write = late.write;
    coef_plan.band_rows = late.band_rows;
    coef_plan.band_row = late.band_row;
    coef_plan.band_last = late.band_last;
    coef_plan.pair = late.pair;
    coef_plan.quad_en = late.quad_en;
    coef_plan.offset = late.offset;
    coef_plan.coef = plan_coef;
    coef_plan.one = late.one;
    coef_plan.fp16 = late.fp16;
  end

  assign coef_plan_valid = plan_valid_q[LookupStages-1];

  // Specials of the writing plans, in beat order
  logic horiz_plan_valid;
  logic horiz_plan_ready;
  logic special_push;
  logic special_room;
  logic special_pop;
  strip_special_t beat_special;
  // Observed by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic special_valid;
  logic [$clog2(SpecialDepth+1)-1:0] special_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign horiz_plan_valid = coef_plan_valid && (!coef_plan.write || special_room);
  assign coef_plan_ready = horiz_plan_ready && (!coef_plan.write || special_room);
  assign special_push = horiz_plan_valid && horiz_plan_ready && coef_plan.write;

  afl_fifo #(
      .WIDTH($bits(strip_special_t)),
      .DEPTH(SpecialDepth)
  ) u_special (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (special_push),
      .in_ready (special_room),
      .in_data  (plan_q[LookupStages-1].special),
      .out_valid(special_valid),
      .out_ready(special_pop),
      .out_data (beat_special),
      .count    (special_count)
  );

  // Quad coefficients
  logic item_enable;
  logic [LookupStages-1:0] item_valid_q;
  afl_strip_item_t [LookupStages-1:0] item_q;
  coef_t [0:0][LONG_TAPS-1:0] item_coef;
  logic coef_item_valid;
  logic coef_item_ready;
  strip_item_t coef_item;

  assign item_enable = !item_valid_q[LookupStages-1] || coef_item_ready;
  assign item_ready  = item_enable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      item_valid_q <= '0;
    end else if (item_enable) begin
      item_valid_q <= {item_valid_q[LookupStages-2:0], item_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (item_enable) begin
      item_q <= {item_q[LookupStages-2:0], item};
    end
  end

  afl_rsmp_phase_coef #(
      .PORTS(1)
  ) u_item_coef (
      .clk     (clk),
      .enable  (item_enable),
      .cfg     (cfg),
      .tbl     (tbl),
      .slot    (item.slot),
      .vertical(1'b1),
      .phase   (item.phase),
      .coef    (item_coef)
  );

  always_comb begin
    // The phases and the slot are spent on the lookup
    /* verilator lint_off UNUSEDSIGNAL */
    afl_strip_item_t late;
    /* verilator lint_on UNUSEDSIGNAL */
    late = item_q[LookupStages-1];
    coef_item.nofetch = late.nofetch;
    coef_item.pass_last = late.pass_last;
    coef_item.rows = late.rows;
    coef_item.hand_back = late.hand_back;
    coef_item.first = late.first;
    coef_item.span = late.span;
    coef_item.descend = late.descend;
    coef_item.one = late.one;
    coef_item.coef = item_coef[0];
    coef_item.quad = late.quad;
    coef_item.fp16 = late.fp16;
    coef_item.clamp_unit = late.clamp_unit;
    coef_item.dest = late.dest;
  end

  assign coef_item_valid = item_valid_q[LookupStages-1];

  // Stages
  logic beat_valid;
  logic beat_ready;
  strip_beat_t beat;

  afl_rsmp_horiz u_horiz (
      .clk          (clk),
      .rst_n        (rst_n),
      .segment_valid(segment_valid),
      .segment_ready(segment_ready),
      .segment      (segment),
      .plan_valid   (horiz_plan_valid),
      .plan_ready   (horiz_plan_ready),
      .plan         (coef_plan),
      .beat_valid   (beat_valid),
      .beat_ready   (beat_ready),
      .beat         (beat)
  );

  assign special_pop = beat_valid && beat_ready;

  afl_rsmp_strip u_strip (
      .clk         (clk),
      .rst_n       (rst_n),
      .beat_valid  (beat_valid),
      .beat_ready  (beat_ready),
      .beat        (beat),
      .beat_special(beat_special),
      .item_valid  (coef_item_valid),
      .item_ready  (coef_item_ready),
      .item        (coef_item),
      .quad_valid  (quad_valid),
      .quad_ready  (quad_ready),
      .quad        (quad),
      .warn        (warn)
  );

endmodule
