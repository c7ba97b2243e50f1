// TNR alpha and beta for one pixel. The interpolated a0 of the pixel and of
// its two neighbours arrive from afl_tnr_sad TNR_SAD_LATENCY clocks after the
// previous alpha; meanwhile the previous alpha gives the temporal cap, with
// the recovery LUT term when fast recovery is on. Then come the optional
// smoothing of a0, the luma and chroma clamps, the cap, the IIR scale and
// the beta curve, in a fixed pipeline of TNR_ALPHA_LATENCY stages in all.
module afl_tnr_alpha
  import afl_pkg::*;
  import afl_tnr_pkg::*;
(
    input  logic               clk,
    // Only the alpha and beta fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  afl_tnr_cfg_t       tnr_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  alpha_t             prev_alpha,
    input  alpha_t       [2:0] a0,          // x - 1, x, x + 1, TNR_SAD_LATENCY later
    output alpha_t             stored,      // luma alpha after the cap
    output alpha_t       [1:0] alpha,       // 0 luma, 1 chroma
    output alpha_t       [1:0] beta
);

  localparam int unsigned Luma = 0;
  localparam int unsigned Chroma = 1;
  localparam int unsigned CapW = ALPHA_W + 2;

  if (TNR_SAD_LATENCY != 6) begin : g_latency_check
    $error("the cap pipeline expects a0 after six stages");
  end

  tnr_round_e calc_round;
  tnr_round_e beta_round;
  assign calc_round = tnr_cfg.out.alpha_round ? TNR_RND_AFZ : TNR_RND_TRUNC;
  assign beta_round = tnr_cfg.out.beta_round ? TNR_RND_AFZ : TNR_RND_TRUNC;

  // 1: recovery LUT segment of min(PA, 1024)
  alpha_t previous_q[1:3];
  logic [10:0] recover_low_q;
  logic signed [11:0] recover_slope_q;
  logic [6:0] recover_fraction_q;
  always_ff @(posedge clk) begin
    logic [10:0] limited;
    logic [ 3:0] segment;
    logic [ 3:0] next;
    logic [10:0] low;
    logic [10:0] high;
    limited = prev_alpha > 11'd1024 ? 11'd1024 : prev_alpha;
    segment = 4'(limited[10:7]);
    // At 1024 the fraction is zero, so the next entry only has to exist
    next = segment + 4'd1;
    if (segment[3]) next = segment;
    low  = tnr_cfg.recover_lut[(segment>4'd8)?4'd8 : segment][10:0];
    high = tnr_cfg.recover_lut[(next>4'd8)?4'd8 : next][10:0];
    recover_low_q <= low;
    recover_slope_q <= 12'(signed'({1'b0, high})) - 12'(signed'({1'b0, low}));
    recover_fraction_q <= limited[6:0];
    previous_q[1] <= prev_alpha;
  end

  // 2: recovery product
  logic [10:0] recover_low2_q;
  logic signed [18:0] recover_product_q;
  always_ff @(posedge clk) begin
    recover_low2_q <= recover_low_q;
    recover_product_q <= 19'(recover_slope_q) * 19'(signed'({1'b0, recover_fraction_q}));
    previous_q[2] <= previous_q[1];
  end

  // 3: increase cap K
  logic [CapW-1:0] increase_q;
  always_ff @(posedge clk) begin
    // The step is at most 11 bits with its sign
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [39:0] step;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [CapW-1:0] recover;
    step = round_shift(40'(recover_product_q), 7, calc_round);
    recover = CapW'(signed'(13'(signed'({2'b00, recover_low2_q})) + 13'(step)));
    increase_q <= CapW'(tnr_cfg.alpha.temp_inc_cap) + (tnr_cfg.ctrl.fast_recover ? recover : '0);
    previous_q[3] <= previous_q[2];
  end

  // 4: cap PA + K, then held until the clamp stage
  logic [CapW-1:0] cap_q[4:7];
  always_ff @(posedge clk) begin
    cap_q[4] <= CapW'(previous_q[3]) + increase_q;
    for (int s = 5; s <= 7; s++) begin
      cap_q[s] <= cap_q[s-1];
    end
  end

  // 7: smoothing across the row
  alpha_t a0_q;
  always_ff @(posedge clk) begin
    logic [12:0] sum;
    // A quarter of four weights of at most 1024 fits 11 bits
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [39:0] smooth;
    /* verilator lint_on UNUSEDSIGNAL */
    sum = 13'(a0[0]) + {1'b0, a0[1], 1'b0} + 13'(a0[2]);
    smooth = round_shift(40'(sum), 2, calc_round);
    a0_q <= tnr_cfg.ctrl.alpha_smooth ? 11'(smooth) : a0[1];
  end

  // 8: clamp per class and cap
  alpha_t [1:0] e_q;
  always_ff @(posedge clk) begin
    logic [10:0] bound_min[2];
    logic [10:0] bound_max[2];
    bound_min[Luma]   = tnr_cfg.alpha.min_luma;
    bound_max[Luma]   = tnr_cfg.alpha.max_luma;
    bound_min[Chroma] = tnr_cfg.alpha.min_chroma;
    bound_max[Chroma] = tnr_cfg.alpha.max_chroma;
    for (int cls = 0; cls < 2; cls++) begin
      logic [10:0] b;
      b = a0_q;
      if (tnr_cfg.ctrl.alpha_clip) begin
        if (b < bound_min[cls]) b = bound_min[cls];
        if (b > bound_max[cls]) b = bound_max[cls];
      end
      if (b > 11'd1024) b = 11'd1024;
      if (tnr_cfg.ctrl.alpha_temp_restrict && CapW'(b) > cap_q[7]) begin
        b = 11'(cap_q[7]);
      end
      e_q[cls] <= b;
    end
  end

  // 9: IIR scale
  alpha_t [1:0] alpha_q;
  alpha_t stored_q[9:11];
  always_ff @(posedge clk) begin
    for (int cls = 0; cls < 2; cls++) begin
      logic signed [39:0] scaled;
      scaled = round_shift(40'(e_q[cls] * tnr_cfg.alpha.scale_iir), 10, calc_round);
      alpha_q[cls] <= scaled > 40'sd1024 ? 11'd1024 : 11'(scaled);
    end
    stored_q[9] <= e_q[Luma];
  end

  // 10: beta slope
  alpha_t [1:0] alpha10_q;
  logic signed [19:0] beta_ramp_q[2];
  always_ff @(posedge clk) begin
    for (int cls = 0; cls < 2; cls++) begin
      // The drop is at most 18 bits with its sign
      /* verilator lint_off UNUSEDSIGNAL */
      logic signed [39:0] drop;
      /* verilator lint_on UNUSEDSIGNAL */
      drop = round_shift((40'(tnr_cfg.beta.x1) - 40'(alpha_q[cls])) * 40'(tnr_cfg.beta.step), 5,
                         beta_round);
      beta_ramp_q[cls] <= 20'(signed'({9'd0, tnr_cfg.beta.max})) - 20'(drop);
      alpha10_q[cls]   <= alpha_q[cls];
    end
    stored_q[10] <= stored_q[9];
  end

  // 11: beta by segment
  alpha_t [1:0] alpha11_q;
  alpha_t [1:0] beta_q;
  always_ff @(posedge clk) begin
    for (int cls = 0; cls < 2; cls++) begin
      logic signed [19:0] value;
      if (alpha10_q[cls] >= tnr_cfg.beta.x1) begin
        value = 20'(tnr_cfg.beta.max);
      end else if (alpha10_q[cls] <= tnr_cfg.beta.x2) begin
        value = 20'(tnr_cfg.beta.min);
      end else begin
        value = beta_ramp_q[cls];
      end
      if (value < 0) value = '0;
      if (value > 20'sd1024) value = 20'sd1024;
      beta_q[cls] <= 11'(value);
      alpha11_q[cls] <= alpha10_q[cls];
    end
    stored_q[11] <= stored_q[10];
  end

  assign stored = stored_q[11];
  assign alpha  = alpha11_q;
  assign beta   = beta_q;

endmodule
