// One pixel of the blender: factor menus, overrides and four FP16 multiply-adds
//
// The source and destination alphas become U1.16 factors, are scaled by K1
// and feed the reference factor menus for color and alpha. Each component is
// then one exactly rounded fs x src + fd x dst, or the destination where the
// channel is masked. The fill-alpha field takes K1 x srcA when the slot is the
// alpha-fill slot and keeps the destination's field otherwise.
module afl_blender_lane (
    input  logic                             clk,
    input  afl_pkg::afl_pixel_t              src,
    input  logic                             fill,
    input  afl_pkg::afl_drain_pixel_t        dst,
    // The alpha override arrives as FP16, and the reserved bits are unused.
    /* verilator lint_off UNUSEDSIGNAL */
    input  afl_pkg::afl_blend_cfg_t          blend,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      [15:0] override_alpha,
    input  logic                             fill_slot,
    output afl_pkg::afl_drain_pixel_t        result,
    output afl_pkg::afl_fp16_warn_t          warn
);
  import afl_pkg::*;
  import afl_fp16_pkg::*;

  localparam int unsigned Components = 4;
  localparam int unsigned Alpha = 3;
  // Stages after the lane input
  localparam int unsigned FactorDelay = TO_U1P16_LATENCY + U1P16_MUL_LATENCY;
  localparam int unsigned FillDelay = FactorDelay + FROM_U1P16_LATENCY;
  localparam int unsigned DotDelay = FactorDelay + 1;
  localparam int unsigned OutDelay = DotDelay + DOT2_LATENCY;

  typedef logic [FACTOR_W-1:0] factor_t;

  function automatic factor_t widen(input logic [15:0] k);
    return FACTOR_W'(k) + FACTOR_W'(k[15]);
  endfunction

  // Stage 0: overrides
  afl_pixel_t source;
  logic [Components-1:0] use_override;
  logic [Components-1:0] mask;

  assign use_override = {
    blend.use_override_a, blend.use_override_b, blend.use_override_g, blend.use_override_r
  };
  assign mask = {blend.mask_a, blend.mask_b, blend.mask_g, blend.mask_r};

  always_comb begin
    afl_pixel_t override_color;
    override_color = {override_alpha, blend.override_b, blend.override_g, blend.override_r};
    for (int c = 0; c < Components; c++) begin
      source[c] = (use_override[c] || fill) ? override_color[c] : src[c];
    end
  end

  // Alpha factors
  factor_t src_alpha;
  factor_t dst_alpha;

  afl_fp16_to_u1p16 u_src_alpha (
      .clk   (clk),
      .en    (1'b1),
      .value (source[Alpha]),
      .factor(src_alpha)
  );

  afl_fp16_to_u1p16 u_dst_alpha (
      .clk   (clk),
      .en    (1'b1),
      .value (dst.color[Alpha]),
      .factor(dst_alpha)
  );

  // Operand delay lines
  afl_pixel_t source_q[1:DotDelay];
  afl_drain_pixel_t dst_q[1:OutDelay];
  factor_t k1_q[1:FactorDelay];
  factor_t k2_q[1:FactorDelay];
  logic [2:0] src_fact_c_q[1:FactorDelay];
  logic [2:0] dst_fact_c_q[1:FactorDelay];
  logic [2:0] src_fact_a_q[1:FactorDelay];
  logic [2:0] dst_fact_a_q[1:FactorDelay];
  logic [Components-1:0] mask_q[1:OutDelay];
  logic fill_slot_q[1:OutDelay];

  always_ff @(posedge clk) begin
    source_q[1] <= source;
    dst_q[1] <= dst;
    k1_q[1] <= widen(blend.k1);
    k2_q[1] <= widen(blend.k2);
    src_fact_c_q[1] <= blend.src_fact_c;
    dst_fact_c_q[1] <= blend.dst_fact_c;
    src_fact_a_q[1] <= blend.src_fact_a;
    dst_fact_a_q[1] <= blend.dst_fact_a;
    mask_q[1] <= mask;
    fill_slot_q[1] <= fill_slot;
    for (int s = 2; s <= DotDelay; s++) begin
      source_q[s] <= source_q[s-1];
    end
    for (int s = 2; s <= FactorDelay; s++) begin
      k1_q[s] <= k1_q[s-1];
      k2_q[s] <= k2_q[s-1];
      src_fact_c_q[s] <= src_fact_c_q[s-1];
      dst_fact_c_q[s] <= dst_fact_c_q[s-1];
      src_fact_a_q[s] <= src_fact_a_q[s-1];
      dst_fact_a_q[s] <= dst_fact_a_q[s-1];
    end
    for (int s = 2; s <= OutDelay; s++) begin
      dst_q[s] <= dst_q[s-1];
      mask_q[s] <= mask_q[s-1];
      fill_slot_q[s] <= fill_slot_q[s-1];
    end
  end

  // Stages 1 and 2: K1 x srcA and K1 x dstA
  factor_t k1_src;
  factor_t k1_dst;

  afl_u1p16_mul u_k1_src (
      .clk    (clk),
      .en     (1'b1),
      .x      (k1_q[TO_U1P16_LATENCY]),
      .y      (src_alpha),
      .product(k1_src)
  );

  afl_u1p16_mul u_k1_dst (
      .clk    (clk),
      .en     (1'b1),
      .x      (k1_q[TO_U1P16_LATENCY]),
      .y      (dst_alpha),
      .product(k1_dst)
  );

  // Stage 3: factor menus. Reserved codes are refused by the configuration
  // check, and give a zero factor here.
  factor_t src_color;
  factor_t dst_color;
  factor_t src_alpha_factor;
  factor_t dst_alpha_factor;
  factor_t src_color_q;
  factor_t dst_color_q;
  factor_t src_alpha_factor_q;
  factor_t dst_alpha_factor_q;

  always_comb begin
    case (src_fact_c_q[FactorDelay])
      SRC_FACT_C_K1: src_color = k1_q[FactorDelay];
      SRC_FACT_C_K1_TIMES_DST: src_color = k1_dst;
      SRC_FACT_C_NEG_K1_TIMES_DST: src_color = FACTOR_ONE - k1_dst;
      SRC_FACT_C_K1_TIMES_SRC: src_color = k1_src;
      default: src_color = '0;
    endcase
    case (dst_fact_c_q[FactorDelay])
      DST_FACT_C_K1: dst_color = k1_q[FactorDelay];
      DST_FACT_C_K2: dst_color = k2_q[FactorDelay];
      DST_FACT_C_K1_TIMES_DST: dst_color = k1_dst;
      DST_FACT_C_NEG_K1_TIMES_DST: dst_color = FACTOR_ONE - k1_dst;
      DST_FACT_C_NEG_K1_TIMES_SRC: dst_color = FACTOR_ONE - k1_src;
      DST_FACT_C_ONE: dst_color = FACTOR_ONE;
      default: dst_color = '0;
    endcase
    case (src_fact_a_q[FactorDelay])
      SRC_FACT_A_K1: src_alpha_factor = k1_q[FactorDelay];
      SRC_FACT_A_K2: src_alpha_factor = k2_q[FactorDelay];
      SRC_FACT_A_NEG_K1_TIMES_DST: src_alpha_factor = FACTOR_ONE - k1_dst;
      default: src_alpha_factor = '0;
    endcase
    case (dst_fact_a_q[FactorDelay])
      DST_FACT_A_K2: dst_alpha_factor = k2_q[FactorDelay];
      DST_FACT_A_NEG_K1_TIMES_SRC: dst_alpha_factor = FACTOR_ONE - k1_src;
      DST_FACT_A_ONE: dst_alpha_factor = FACTOR_ONE;
      default: dst_alpha_factor = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    src_color_q <= src_color;
    dst_color_q <= dst_color;
    src_alpha_factor_q <= src_alpha_factor;
    dst_alpha_factor_q <= dst_alpha_factor;
  end

  // Fill alpha, K1 x srcA as FP16
  logic [15:0] fill_alpha;
  logic [15:0] fill_alpha_q[FillDelay+1:OutDelay];

  afl_fp16_from_u1p16 u_fill_alpha (
      .clk   (clk),
      .en    (1'b1),
      .factor(k1_src),
      .value (fill_alpha)
  );

  always_ff @(posedge clk) begin
    fill_alpha_q[FillDelay+1] <= fill_alpha;
    for (int s = FillDelay + 2; s <= OutDelay; s++) begin
      fill_alpha_q[s] <= fill_alpha_q[s-1];
    end
  end

  // Stages 4 to 9: multiply-adds
  afl_pixel_t blended;

  for (genvar c = 0; c < Components; c++) begin : g_component
    afl_fp16_dot2 u_dot2 (
        .clk(clk),
        .en (1'b1),
        .fa (c == Alpha ? src_alpha_factor_q : src_color_q),
        .a  (source_q[DotDelay][c]),
        .fb (c == Alpha ? dst_alpha_factor_q : dst_color_q),
        .b  (dst_q[DotDelay].color[c]),
        .y  (blended[c])
    );
  end

  // Stage 10: channel masks, fill alpha and warnings
  afl_fp16_warn_t warn_next;

  always_comb begin
    warn_next = '0;
    for (int c = 0; c < Components; c++) begin
      if (!mask_q[OutDelay][c]) begin
        warn_next.nan = warn_next.nan || fp16_is_nan(blended[c][14:0]);
        warn_next.pos_inf = warn_next.pos_inf || (fp16_is_inf(blended[c][14:0]) && !blended[c][15]);
        warn_next.neg_inf = warn_next.neg_inf || (fp16_is_inf(blended[c][14:0]) && blended[c][15]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < Components; c++) begin
      result.color[c] <= mask_q[OutDelay][c] ? dst_q[OutDelay].color[c] : blended[c];
    end
    result.fill_alpha <= fill_slot_q[OutDelay] ? fill_alpha_q[OutDelay]
                                               : dst_q[OutDelay].fill_alpha;
    warn <= warn_next;
  end

endmodule
