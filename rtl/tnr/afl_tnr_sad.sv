// TNR motion measure of one quad: the channel-weighted 3x3 SAD against the
// previous frame and the nine-point alpha LUT, at the quad's four pixels and
// at the pixel on each side of it, which alpha smoothing needs. The
// differences and channel terms are formed once per window column and shared
// by the positions that overlap there. A fixed pipeline of TNR_SAD_LATENCY
// stages with no stall.
module afl_tnr_sad
  import afl_pkg::*;
  import afl_tnr_pkg::*;
(
    input  logic                                  clk,
    // Only the SAD fields, the alpha LUT and its rounding are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  afl_tnr_cfg_t                          tnr_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tnr_pix_t     [              2:0][7:0] cur,      // rows y - 1 to y + 1
    input  tnr_pix_t     [              2:0][7:0] prev,
    output alpha_t       [SAD_POSITIONS-1:0]      a0        // lane - 1 to lane 4
);

  tnr_round_e calc_round;
  assign calc_round = tnr_cfg.out.alpha_round ? TNR_RND_AFZ : TNR_RND_TRUNC;

  // 1: differences at 12 bits
  logic [2:0][7:0][CHANNELS-1:0][11:0] diff_q;
  always_ff @(posedge clk) begin
    for (int r = 0; r < 3; r++) begin
      for (int m = 0; m < 8; m++) begin
        for (int ch = 0; ch < CHANNELS; ch++) begin
          logic [11:0] a;
          logic [11:0] b;
          a = cur[r][m][ch][15:4];
          b = prev[r][m][ch][15:4];
          diff_q[r][m][ch] <= a > b ? a - b : b - a;
        end
      end
    end
  end

  // 2: channel weights
  logic [5:0] weight_luma;
  logic [4:0] weight_chroma;
  logic [2:0][7:0][19:0] term_q;
  // The weights hold still for the job, so we register them to keep the
  // subtraction out of the multiply stage
  always_ff @(posedge clk) begin
    weight_luma <= tnr_cfg.sad.weight_luma;
    weight_chroma <= tnr_cfg.sad.weight_luma > 6'd32 ? 5'd0 :
        5'((6'd32 - tnr_cfg.sad.weight_luma) >> 1);
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < 3; r++) begin
      for (int m = 0; m < 8; m++) begin
        term_q[r][m] <= 20'(weight_luma) * 20'(diff_q[r][m][1])
            + 20'(weight_chroma) * (20'(diff_q[r][m][0]) + 20'(diff_q[r][m][2]));
      end
    end
  end

  // 3: sum of nine per position
  logic [SAD_POSITIONS-1:0][23:0] sad_q;
  always_ff @(posedge clk) begin
    for (int p = 0; p < SAD_POSITIONS; p++) begin
      logic [23:0] sum;
      sum = '0;
      for (int r = 0; r < 3; r++) begin
        for (int m = p; m < p + 3; m++) begin
          sum = sum + 24'(term_q[r][m]);
        end
      end
      sad_q[p] <= sum;
    end
  end

  // 4: multiplier and saturation
  logic [SAD_POSITIONS-1:0][11:0] m_q;
  always_ff @(posedge clk) begin
    for (int p = 0; p < SAD_POSITIONS; p++) begin
      logic [29:0] scaled;
      scaled = 30'(sad_q[p] * tnr_cfg.sad.multiplier) >> 8;
      m_q[p] <= scaled > 30'd4095 ? 12'd4095 : 12'(scaled);
    end
  end

  // 5: LUT segment
  logic [SAD_POSITIONS-1:0][10:0] lut_low_q;
  logic signed [21:0] lut_product_q[SAD_POSITIONS];
  always_ff @(posedge clk) begin
    for (int p = 0; p < SAD_POSITIONS; p++) begin
      logic [ 2:0] segment;
      logic [ 8:0] fraction;
      logic [10:0] low;
      logic [10:0] high;
      segment = m_q[p][11:9];
      fraction = m_q[p][8:0];
      low = tnr_cfg.alpha_lut[segment][10:0];
      high = tnr_cfg.alpha_lut[segment+4'd1][10:0];
      lut_low_q[p] <= low;
      lut_product_q[p] <= (22'(signed'({1'b0, high})) - 22'(signed'({1'b0, low})))
          * 22'(signed'({1'b0, fraction}));
    end
  end

  // 6: interpolated alpha
  always_ff @(posedge clk) begin
    for (int p = 0; p < SAD_POSITIONS; p++) begin
      // The step is at most 11 bits with its sign
      /* verilator lint_off UNUSEDSIGNAL */
      logic signed [39:0] step;
      /* verilator lint_on UNUSEDSIGNAL */
      logic signed [12:0] value;
      step  = round_shift(40'(lut_product_q[p]), 9, calc_round);
      value = 13'(signed'({2'b00, lut_low_q[p]})) + 13'(step);
      a0[p] <= value > 13'sd1024 ? 11'd1024 : 11'(value);
    end
  end

endmodule
