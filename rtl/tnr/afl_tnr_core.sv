// TNR arithmetic for one output quad per clock: the motion measure at the
// quad's pixels and their outer neighbours, per lane the alpha and beta
// unit, three bilateral filters and three blends, then the TNR frame's codes
// (or FP16 values) and the row addresses of its planes and the alpha surface. A
// fixed pipeline of CORE_LATENCY stages without stalls; the walker issues a
// quad only when the result FIFO behind has room for it.
module afl_tnr_core
  import afl_pkg::*;
  import afl_tnr_pkg::*;
#(
    parameter int unsigned CORE_LATENCY = 17
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  clear,
    input  afl_tnr_cfg_t                          tnr_cfg,
    input  logic         [      15:0]             seed,
    input  logic                                  hood_valid,
    input  tnr_hood_t                             hood,
    output logic                                  result_valid,
    output tnr_result_t                           result,
    output logic         [       2:0][ADDR_W-1:0] tnr_row_addr,
    output logic         [ADDR_W-1:0]             alpha_row_addr
);

  localparam int unsigned BilateralLatency = TNR_BILATERAL_LATENCY;
  localparam int unsigned BlendLatency = TNR_BLEND_LATENCY;

  if (TNR_BILATERAL_LATENCY != TNR_ALPHA_LATENCY) begin : g_latency_check
    $error("alpha and bilateral latencies out of step");
  end
  localparam int unsigned AddrLatency = 3;

  typedef struct packed {
    logic signed [COORD_W:0] x;
    afl_coord_t              y;
    logic [3:0]              lanes;
    logic                    row_end;
  } position_t;

  // Valid and position beside the arithmetic
  logic [CORE_LATENCY-1:0] valid_q;
  position_t position_q[CORE_LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[CORE_LATENCY-2:0], hood_valid};
    end
  end

  always_ff @(posedge clk) begin
    position_q[0] <= '{x: hood.x, y: hood.y, lanes: hood.lanes, row_end: hood.row_end};
    for (int s = 1; s < CORE_LATENCY; s++) begin
      position_q[s] <= position_q[s-1];
    end
  end

  // Settings
  logic [4:0] depth;
  logic fp16_out;
  logic sub_y;
  afl_round_e round_mode;
  afl_format_e format;
  // Only the depth and the vertical subsampling are read
  /* verilator lint_off UNUSEDSIGNAL */
  afl_out_pkg::afl_out_fmt_t format_info;
  /* verilator lint_on UNUSEDSIGNAL */
  assign format = tnr_cfg.out.pixel_format;
  assign format_info = afl_out_pkg::out_format(format);

  // Job settings that steer the blend's code stages, registered like the
  // SAD weights
  always_ff @(posedge clk) begin
    case (format_info.depth)
      afl_out_pkg::DEPTH_10: depth <= 5'd10;
      afl_out_pkg::DEPTH_12: depth <= 5'd12;
      afl_out_pkg::DEPTH_16: depth <= 5'd16;
      default: depth <= 5'd8;
    endcase
    fp16_out <= format == FMT_FP16_RGBA;
    sub_y <= format_info.sub_y;
    round_mode <= tnr_cfg.out.round_mode;
  end

  // Precision modes
  code16_t code_mask;
  logic legacy;
  always_ff @(posedge clk) begin
    if (tnr_cfg.ctrl.power_save_8b) begin
      code_mask <= 16'hFF00;
    end else if (tnr_cfg.ctrl.legacy) begin
      code_mask <= 16'hFFF0;
    end else begin
      code_mask <= 16'hFFFF;
    end
    legacy <= tnr_cfg.ctrl.legacy && !tnr_cfg.ctrl.power_save_8b;
  end

  // The masks go on the codes that leave the window, since the apron keeps
  // the input as it came
  tnr_pix_t [4:0][7:0] cur;
  tnr_pix_t [2:0][7:0] prev;
  always_comb begin
    for (int m = 0; m < 8; m++) begin
      for (int ch = 0; ch < CHANNELS; ch++) begin
        for (int r = 0; r < 5; r++) begin
          cur[r][m][ch] = hood.cur[r][m][ch] & code_mask;
        end
        for (int r = 0; r < 3; r++) begin
          prev[r][m][ch] = hood.prev[r][m][ch] & code_mask;
        end
      end
    end
  end

  // Motion measure at the six positions of the quad
  alpha_t [SAD_POSITIONS-1:0] a0;

  afl_tnr_sad u_sad (
      .clk    (clk),
      .tnr_cfg(tnr_cfg),
      .cur    (cur[3:1]),
      .prev   (prev),
      .a0     (a0)
  );

  // Stochastic rounding noise, from the position that reaches the blends'
  // rounding stage DITHER_LATENCY clocks later
  localparam int unsigned DitherStage = BilateralLatency + 3 - afl_out_pkg::DITHER_LATENCY;
  localparam int unsigned DitherCoordW = afl_out_pkg::DITHER_COORD_W;

  logic [3:0][CHANNELS-1:0][15:0] noise;

  afl_out_dither #(
      .LANES     (4),
      .COMPONENTS(CHANNELS)
  ) u_dither (
      .clk      (clk),
      .en       (1'b1),
      .transpose(1'b0),
      .flip_x   (1'b0),
      .flip_y   (1'b0),
      .last_x   ('0),
      .last_y   ('0),
      .seed     (seed),
      .x        (position_q[DitherStage].x[DitherCoordW-1:0]),
      .y        (position_q[DitherStage].y[DitherCoordW-1:0]),
      .column   (1'b0),
      .noise    (noise)
  );

  code16_t [3:0][CHANNELS-1:0] code;
  logic [3:0][CHANNELS-1:0][15:0] fp16;
  alpha_t [3:0] stored;

  for (genvar lane = 0; lane < 4; lane++) begin : g_lane
    // Bilateral settings of this lane. A chroma domain coefficient would
    // otherwise drive the weight products of eight filters, so every lane
    // loads its own copy, and keep holds the copies apart through synthesis.
    // They trail tnr_cfg by one clock, which is safe because no quad reaches
    // the core in the clock after a job start.
    (* keep *) logic domain_en_q;
    (* keep *) logic range_en_q;
    (* keep *) logic [11:0][7:0] domain_q;
    (* keep *) logic [3:0] luma_shift_q;
    (* keep *) logic [3:0] chroma_shift_q;

    always_ff @(posedge clk) begin
      domain_en_q    <= tnr_cfg.ctrl.bilateral_domain;
      range_en_q     <= tnr_cfg.ctrl.bilateral_range;
      domain_q       <= tnr_cfg.domain_coeff;
      luma_shift_q   <= tnr_cfg.range_shift.luma;
      chroma_shift_q <= tnr_cfg.range_shift.chroma;
    end

    // Alpha and beta
    alpha_t alpha_stored;
    alpha_t [1:0] alpha;
    alpha_t [1:0] beta;

    afl_tnr_alpha u_alpha (
        .clk       (clk),
        .tnr_cfg   (tnr_cfg),
        .prev_alpha(hood.prev_alpha[lane]),
        .a0        (a0[lane+2:lane]),
        .stored    (alpha_stored),
        .alpha     (alpha),
        .beta      (beta)
    );

    // Center and previous values up to the blend
    tnr_pix_t center_q  [BilateralLatency];
    tnr_pix_t previous_q[BilateralLatency];
    always_ff @(posedge clk) begin
      center_q[0]   <= cur[2][lane+2];
      previous_q[0] <= prev[1][lane+2];
      for (int s = 1; s < BilateralLatency; s++) begin
        center_q[s]   <= center_q[s-1];
        previous_q[s] <= previous_q[s-1];
      end
    end

    // Alpha surface value up to the format stage
    alpha_t stored_delay_q[BlendLatency];
    always_ff @(posedge clk) begin
      stored_delay_q[0] <= alpha_stored;
      for (int s = 1; s < BlendLatency; s++) begin
        stored_delay_q[s] <= stored_delay_q[s-1];
      end
    end
    assign stored[lane] = stored_delay_q[BlendLatency-1];

    for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_channel
      localparam int unsigned Class = ch == 1 ? 0 : 1;
      code16_t [4:0][4:0] taps;
      code16_t filtered;
      always_comb begin
        for (int r = 0; r < 5; r++) begin
          for (int c = 0; c < 5; c++) begin
            taps[r][c] = cur[r][lane+c][ch];
          end
        end
      end

      afl_tnr_bilateral u_bilateral (
          .clk        (clk),
          .domain_en  (domain_en_q),
          .range_en   (range_en_q),
          .domain     (Class == 0 ? domain_q[5:0] : domain_q[11:6]),
          .range_table(Class == 0 ? tnr_cfg.range_luma : tnr_cfg.range_chroma),
          .range_shift(Class == 0 ? luma_shift_q : chroma_shift_q),
          .taps       (taps),
          .filtered   (filtered)
      );

      afl_tnr_blend u_blend (
          .clk        (clk),
          .beta_blend (tnr_cfg.ctrl.beta_blend),
          .alpha_blend(tnr_cfg.ctrl.alpha_blend),
          .beta_rne   (tnr_cfg.out.beta_round),
          .alpha_rne  (tnr_cfg.out.alpha_round),
          .legacy     (legacy),
          .depth      (depth),
          .round_mode (round_mode),
          .noise      (noise[lane][ch]),
          .center     (center_q[BilateralLatency-1][ch]),
          .filtered   (filtered),
          .previous   (previous_q[BilateralLatency-1][ch]),
          .alpha      (alpha[Class]),
          .beta       (beta[Class]),
          .code       (code[lane][ch]),
          .fp16       (fp16[lane][ch])
      );
    end
  end

  // Codes or FP16 values
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 4; lane++) begin
      result.code[lane]  <= fp16_out ? fp16[lane] : code[lane];
      result.alpha[lane] <= 16'(stored[lane]);
    end
  end

  assign result.x = position_q[CORE_LATENCY-1].x;
  assign result.y = position_q[CORE_LATENCY-1].y;
  assign result.lanes = position_q[CORE_LATENCY-1].lanes;
  assign result.row_end = position_q[CORE_LATENCY-1].row_end;
  assign result_valid = valid_q[CORE_LATENCY-1];

  // Row addresses, y x pitch in two halves. A 4:2:0 frame's chroma rows are
  // y / 2.
  localparam int unsigned AddrStage = CORE_LATENCY - AddrLatency - 1;
  logic [2:0][31:0] tnr_lo_q;
  logic [2:0][31:0] tnr_hi_q;
  logic [31:0] alpha_lo_q;
  logic [31:0] alpha_hi_q;
  logic [1:0][2:0][ADDR_W-1:0] tnr_row_q;
  logic [ADDR_W-1:0] alpha_row_q[2];

  always_ff @(posedge clk) begin
    afl_coord_t y;
    afl_coord_t chroma_y;
    y = position_q[AddrStage].y;
    chroma_y = sub_y ? y >> 1 : y;
    for (int p = 0; p < 3; p++) begin
      afl_coord_t row;
      row = p == 0 ? y : chroma_y;
      tnr_lo_q[p] <= row * tnr_cfg.plane_pitch[p][15:0];
      tnr_hi_q[p] <= row * tnr_cfg.plane_pitch[p][31:16];
      tnr_row_q[0][p] <= ADDR_W'(tnr_lo_q[p]) + (ADDR_W'(tnr_hi_q[p]) << 16);
      tnr_row_q[1][p] <= tnr_row_q[0][p] + tnr_cfg.plane_addr[p][ADDR_W-1:0];
    end
    alpha_lo_q <= y * tnr_cfg.alpha_pitch[15:0];
    alpha_hi_q <= y * tnr_cfg.alpha_pitch[31:16];
    alpha_row_q[0] <= ADDR_W'(alpha_lo_q) + (ADDR_W'(alpha_hi_q) << 16);
    alpha_row_q[1] <= alpha_row_q[0] + tnr_cfg.alpha_addr[ADDR_W-1:0];
  end

  assign tnr_row_addr   = tnr_row_q[1];
  assign alpha_row_addr = alpha_row_q[1];

endmodule
