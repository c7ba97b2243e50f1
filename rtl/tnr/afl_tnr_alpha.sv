// TNR motion weight for one pixel: the channel-weighted 3x3 SAD against the
// previous frame, the nine-point alpha LUT, the luma and chroma clamps, the
// temporal increase cap against the previous alpha, the IIR scale and the
// beta curve. A fixed pipeline of TNR_ALPHA_LATENCY stages with no stall.
module afl_tnr_alpha
  import afl_pkg::*;
  import afl_tnr_pkg::*;
(
    input  logic                    clk,
    // Only the SAD, alpha and beta fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  afl_tnr_cfg_t            tnr_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tnr_pix_t     [2:0][2:0] cur,         // rows, columns
    input  tnr_pix_t     [2:0][2:0] prev,
    input  alpha_t                  prev_alpha,
    output alpha_t                  stored,      // luma alpha after the cap
    output alpha_t       [1:0]      alpha,       // 0 luma, 1 chroma
    output alpha_t       [1:0]      beta
);

  localparam int unsigned Luma = 0;
  localparam int unsigned Chroma = 1;

  tnr_round_e calc_round;
  tnr_round_e beta_round;
  assign calc_round = tnr_cfg.out.alpha_round ? TNR_RND_AFZ : TNR_RND_TRUNC;
  assign beta_round = tnr_cfg.out.beta_round ? TNR_RND_AFZ : TNR_RND_TRUNC;

  // Previous alpha beside the SAD stages
  alpha_t prev_alpha_q[1:6];
  always_ff @(posedge clk) begin
    prev_alpha_q[1] <= prev_alpha;
    for (int s = 2; s <= 6; s++) begin
      prev_alpha_q[s] <= prev_alpha_q[s-1];
    end
  end

  // 1: differences at 12 bits
  logic [8:0][2:0][11:0] diff_q;
  always_ff @(posedge clk) begin
    for (int r = 0; r < 3; r++) begin
      for (int c = 0; c < 3; c++) begin
        for (int ch = 0; ch < CHANNELS; ch++) begin
          logic [11:0] a;
          logic [11:0] b;
          a = cur[r][c][ch][15:4];
          b = prev[r][c][ch][15:4];
          diff_q[3*r+c][ch] <= a > b ? a - b : b - a;
        end
      end
    end
  end

  // 2: channel weights
  logic [5:0] weight_luma;
  logic [4:0] weight_chroma;
  logic [8:0][19:0] term_q;
  // The weights hold still for the job, so we register them to keep the
  // subtraction out of the multiply stage
  always_ff @(posedge clk) begin
    weight_luma <= tnr_cfg.sad.weight_luma;
    weight_chroma <= tnr_cfg.sad.weight_luma > 6'd32 ? 5'd0 :
        5'((6'd32 - tnr_cfg.sad.weight_luma) >> 1);
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < 9; p++) begin
      term_q[p] <= 20'(weight_luma) * 20'(diff_q[p][1])
          + 20'(weight_chroma) * (20'(diff_q[p][0]) + 20'(diff_q[p][2]));
    end
  end

  // 3: sum of the nine
  logic [23:0] sad_q;
  always_ff @(posedge clk) begin
    logic [23:0] sum;
    sum = '0;
    for (int p = 0; p < 9; p++) begin
      sum = sum + 24'(term_q[p]);
    end
    sad_q <= sum;
  end

  // 4: multiplier and saturation
  logic [11:0] m_q;
  always_ff @(posedge clk) begin
    logic [29:0] scaled;
    scaled = 30'(sad_q * tnr_cfg.sad.multiplier) >> 8;
    m_q <= scaled > 30'd4095 ? 12'd4095 : 12'(scaled);
  end

  // 5: LUT segment
  logic [10:0] lut_low_q;
  logic signed [21:0] lut_product_q;
  always_ff @(posedge clk) begin
    logic [ 2:0] segment;
    logic [ 8:0] fraction;
    logic [10:0] low;
    logic [10:0] high;
    segment = m_q[11:9];
    fraction = m_q[8:0];
    low = tnr_cfg.alpha_lut[segment][10:0];
    high = tnr_cfg.alpha_lut[segment+4'd1][10:0];
    lut_low_q <= low;
    lut_product_q <= (22'(signed'({1'b0, high})) - 22'(signed'({1'b0, low}))) * 22'(signed'({1'b0, fraction}));
  end

  // 6: interpolated alpha
  logic [10:0] a0_q;
  always_ff @(posedge clk) begin
    // The step is at most 11 bits with its sign
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [39:0] step;
    /* verilator lint_on UNUSEDSIGNAL */
    logic signed [12:0] value;
    step  = round_shift(40'(lut_product_q), 9, calc_round);
    value = 13'(signed'({2'b00, lut_low_q})) + 13'(step);
    a0_q <= value > 13'sd1024 ? 11'd1024 : 11'(value);
  end

  // 7: clamp per class and cap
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
      logic [11:0] cap;
      b = a0_q;
      if (tnr_cfg.ctrl.alpha_clip) begin
        if (b < bound_min[cls]) b = bound_min[cls];
        if (b > bound_max[cls]) b = bound_max[cls];
      end
      if (b > 11'd1024) b = 11'd1024;
      cap = 12'(prev_alpha_q[6]) + 12'(tnr_cfg.alpha.temp_inc_cap);
      if (tnr_cfg.ctrl.alpha_temp_restrict && 12'(b) > cap) begin
        b = 11'(cap);
      end
      e_q[cls] <= b;
    end
  end

  // 8: IIR scale
  alpha_t [1:0] alpha_q;
  alpha_t stored_q[8:10];
  always_ff @(posedge clk) begin
    for (int cls = 0; cls < 2; cls++) begin
      logic signed [39:0] scaled;
      scaled = round_shift(40'(e_q[cls] * tnr_cfg.alpha.scale_iir), 10, calc_round);
      alpha_q[cls] <= scaled > 40'sd1024 ? 11'd1024 : 11'(scaled);
    end
    stored_q[8] <= e_q[Luma];
  end

  // 9: beta slope
  alpha_t [1:0] alpha9_q;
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
      alpha9_q[cls] <= alpha_q[cls];
    end
    stored_q[9] <= stored_q[8];
  end

  // 10: beta by segment
  alpha_t [1:0] alpha10_q;
  alpha_t [1:0] beta_q;
  always_ff @(posedge clk) begin
    for (int cls = 0; cls < 2; cls++) begin
      logic signed [19:0] value;
      if (alpha9_q[cls] >= tnr_cfg.beta.x1) begin
        value = 20'(tnr_cfg.beta.max);
      end else if (alpha9_q[cls] <= tnr_cfg.beta.x2) begin
        value = 20'(tnr_cfg.beta.min);
      end else begin
        value = beta_ramp_q[cls];
      end
      if (value < 0) value = '0;
      if (value > 20'sd1024) value = 20'sd1024;
      beta_q[cls] <= 11'(value);
      alpha10_q[cls] <= alpha9_q[cls];
    end
    stored_q[10] <= stored_q[9];
  end

  assign stored = stored_q[10];
  assign alpha  = alpha10_q;
  assign beta   = beta_q;

endmodule
