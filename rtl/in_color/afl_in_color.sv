// Input color pipeline: per-slot color stages ending in FP16 RGBA
//
// Quads pass every stage in order, each stage enabled or bypassed by the
// slot's bits with the same latency either way, so the pipeline is one
// fixed-length chain under one clock enable, the output buffer's ready.
// Fixed-point codes become FP32 linear light at the EOTF or the domain
// change, PQ values are 28-bit fixed point, and the result is rounded to
// FP16 at the end. A quad that needs a slot curve no working set holds waits
// at the input while the curve is copied.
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
  import afl_color_pkg::*;

  typedef struct packed {
    afl_quad_t quad;
    logic      fp16_source;
    logic      curves;       // holds a working set
    logic      set;
  } side_t;

  localparam int unsigned SideW = $bits(side_t);
  // Index of the per-slot arrays; the configuration check keeps slots below NUM_SLOTS
  localparam int unsigned SlotIndexW = $clog2(NUM_SLOTS);
  localparam int unsigned Segments = 10;
  localparam int unsigned SetLead = 6;  // LUT lane clocks from input to RAM address
  // The LUT and tone map stages wait in RAM delay buffers, the matrices in flops
  localparam int unsigned RamLatency = LUT_LATENCY;

  typedef enum int unsigned {
    SEG_YUV      = 0,
    SEG_EOTF     = 1,
    SEG_DOMAIN   = 2,
    SEG_LMS      = 3,
    SEG_PQ       = 4,
    SEG_ICTCP    = 5,
    SEG_TONE     = 6,
    SEG_LMS_BACK = 7,
    SEG_LINEAR   = 8,
    SEG_RGB      = 9
  } segment_e;

  logic advance;
  logic [Segments:0] seg_valid;
  side_t [Segments:0] seg_side;
  logic [Segments:0][PPC-1:0][3:0][31:0] seg_value;
  logic [Segments-1:0][PPC-1:0][3:0][31:0] computed;
  logic [Segments-1:0] seg_enable;
  // Only the stages that check warnings or take bypassed values read these.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Segments-1:0] pre_valid;
  side_t [Segments-1:0] pre_side;
  logic [Segments-1:0] pre_enable;
  logic [Segments-1:0][PPC-1:0][3:0][31:0] pre_value;
  /* verilator lint_on UNUSEDSIGNAL */

  afl_slot_cfg_t seg_cfg[Segments];

  // Job configuration, registered where it enters. The unit sees each job
  // one clock late, which no quad notices, because the slot settings hold
  // still for the whole job and its first quad comes long after the start.
  afl_slot_cfg_t [NUM_SLOTS-1:0] slot_q;
  logic job_start_q;
  logic job_active_q;

  always_ff @(posedge clk) begin
    slot_q <= cfg.cfg.slot[NUM_SLOTS-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_start_q  <= 1'b0;
      job_active_q <= 1'b0;
    end else begin
      job_start_q  <= cfg.job_start;
      job_active_q <= cfg.job_active;
    end
  end

  // -------------------------------------------------------------------------
  // Input and working-set grant
  // -------------------------------------------------------------------------
  logic skid_valid;
  logic skid_take;
  afl_src_quad_t skid_item;
  // Only the stage enables and the format are read at the input.
  /* verilator lint_off UNUSEDSIGNAL */
  afl_slot_cfg_t in_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic needs_curve;
  logic grant;
  logic grant_set;
  logic acquire;
  logic retire;
  logic retire_set;
  logic [NUM_SLOTS-1:0] needs;

  afl_skid #(
      .WIDTH($bits(afl_src_quad_t))
  ) u_in_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (quad_in.valid),
      .in_ready (quad_in.ready),
      .in_data  (quad_in.data),
      .out_valid(skid_valid),
      .out_ready(skid_take),
      .out_data (skid_item)
  );

  assign in_cfg = slot_q[skid_item.quad.slot[SlotIndexW-1:0]];
  assign needs_curve = in_cfg.ctrl.eotf_en || in_cfg.ctrl.tone_map_en;
  assign skid_take = advance && (!needs_curve || grant);
  assign acquire = skid_valid && skid_take && needs_curve;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      needs[s] = slot_q[s].ctrl.enable && (slot_q[s].ctrl.eotf_en || slot_q[s].ctrl.tone_map_en);
    end
  end

  // Slot settings of each segment, picked as its item enters. The matrices
  // and curve settings then come from registers instead of through an
  // eight-way slot select in front of the first multiply.
  logic [Segments-1:0][SLOT_W-1:0] entering_slot;

  for (genvar k = 0; k < Segments; k++) begin : g_cfg
    if (k == 0) begin : g_first
      assign entering_slot[k] = skid_item.quad.slot;
    end else begin : g_next
      assign entering_slot[k] = pre_side[k-1].quad.slot;
    end

    always_ff @(posedge clk) begin
      if (advance) begin
        seg_cfg[k] <= slot_q[entering_slot[k][SlotIndexW-1:0]];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seg_valid[0] <= 1'b0;
    end else if (advance) begin
      seg_valid[0] <= skid_valid && (!needs_curve || grant);
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      seg_side[0].quad <= skid_item.quad;
      seg_side[0].fp16_source <= in_cfg.fmt.pixel_format == FMT_FP16_RGBA;
      seg_side[0].curves <= needs_curve;
      seg_side[0].set <= grant_set;
      for (int lane = 0; lane < PPC; lane++) begin
        for (int c = 0; c < 4; c++) begin
          seg_value[0][lane][c] <= 32'($signed(skid_item.pixel[lane][c]));
          if (in_cfg.fmt.pixel_format == FMT_FP16_RGBA) begin
            seg_value[0][lane][c] <= {16'd0, skid_item.pixel[lane][c][15:0]};
          end
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Curves
  // -------------------------------------------------------------------------
  afl_curve_hdr_t [NUM_SLOTS-1:0][2:0] eotf_header;
  afl_curve_hdr_t [NUM_SLOTS-1:0] tone_header;
  afl_curve_hdr_t [2:0] fitp_header;
  afl_curve_hdr_t [2:0] bitp_header;
  logic [SetLead-1:0] eotf_set_q;
  logic [SetLead-1:0] tone_set_q;
  logic [PPC-1:0][2:0][7:0][5:0] eotf_rd_addr;
  logic [PPC-1:0][2:0][7:0][ENTRY_W-1:0] eotf_rd_data;
  logic [PPC-1:0][2:0][ENTRY_W-1:0] eotf_end_entry;
  logic [PPC-1:0][7:0][6:0] tone_rd_addr;
  logic [PPC-1:0][7:0][ENTRY_W-1:0] tone_rd_data;
  logic [PPC-1:0][ENTRY_W-1:0] tone_end_entry;

  always_ff @(posedge clk) begin
    if (advance) begin
      eotf_set_q <= {eotf_set_q[SetLead-2:0], seg_side[SEG_EOTF].set};
      tone_set_q <= {tone_set_q[SetLead-2:0], seg_side[SEG_TONE].set};
    end
  end

  afl_in_color_curves u_curves (
      .clk           (clk),
      .rst_n         (rst_n),
      .tbl           (tbl),
      .job_start     (job_start_q),
      .job_active    (job_active_q),
      .needs         (needs),
      .request       (skid_valid && needs_curve),
      .request_slot  (skid_item.quad.slot),
      .grant         (grant),
      .grant_set     (grant_set),
      .acquire       (acquire),
      .retire        (retire),
      .retire_set    (retire_set),
      .eotf_header   (eotf_header),
      .tone_header   (tone_header),
      .rd_en         (advance),
      .eotf_set      (eotf_set_q[SetLead-1]),
      .eotf_rd_addr  (eotf_rd_addr),
      .eotf_rd_data  (eotf_rd_data),
      .eotf_end_entry(eotf_end_entry),
      .tone_set      (tone_set_q[SetLead-1]),
      .tone_rd_addr  (tone_rd_addr),
      .tone_rd_data  (tone_rd_data),
      .tone_end_entry(tone_end_entry)
  );

  // A quad gives its set back once it has left the tone map, the last reader.
  assign retire = advance && seg_valid[SEG_TONE+1] && seg_side[SEG_TONE+1].curves;
  assign retire_set = seg_side[SEG_TONE+1].set;

  // Job curves
  logic [PPC-1:0][2:0][7:0][5:0] fitp_rd_addr;
  logic [PPC-1:0][2:0][7:0][ENTRY_W-1:0] fitp_rd_data;
  logic [PPC-1:0][2:0][ENTRY_W-1:0] fitp_end_entry;
  logic [PPC-1:0][2:0][7:0][5:0] bitp_rd_addr;
  logic [PPC-1:0][2:0][7:0][ENTRY_W-1:0] bitp_rd_data;
  logic [PPC-1:0][2:0][ENTRY_W-1:0] bitp_end_entry;

  afl_lut_table #(
      .TABLE    (TABLE_FITP),
      .LANES    (PPC),
      .INTERVALS(512)
  ) u_fitp_table (
      .clk      (clk),
      .rst_n    (rst_n),
      .tbl      (tbl),
      .header   (fitp_header),
      .rd_en    (advance),
      .rd_addr  (fitp_rd_addr),
      .rd_data  (fitp_rd_data),
      .end_entry(fitp_end_entry)
  );

  afl_lut_table #(
      .TABLE    (TABLE_BITP),
      .LANES    (PPC),
      .INTERVALS(512)
  ) u_bitp_table (
      .clk      (clk),
      .rst_n    (rst_n),
      .tbl      (tbl),
      .header   (bitp_header),
      .rd_en    (advance),
      .rd_addr  (bitp_rd_addr),
      .rd_data  (bitp_rd_data),
      .end_entry(bitp_end_entry)
  );

  // Tone-map gaps of every slot
  afl_tm_cfg_t [NUM_SLOTS-1:0] slot_tone;
  logic [NUM_SLOTS-1:0][1:0][24:0] gap_inverse;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_tone[s] = slot_q[s].tm;
    end
  end

  afl_in_color_tone_setup u_tone_setup (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (job_start_q),
      .tone       (slot_tone),
      .gap_inverse(gap_inverse)
  );

  // -------------------------------------------------------------------------
  // Stage enables
  // -------------------------------------------------------------------------
  assign seg_enable[SEG_YUV] = seg_cfg[SEG_YUV].ctrl.fmt_mat_en;
  assign seg_enable[SEG_EOTF] = seg_cfg[SEG_EOTF].ctrl.eotf_en;
  assign seg_enable[SEG_DOMAIN] = 1'b1;
  assign seg_enable[SEG_LMS] = seg_cfg[SEG_LMS].ctrl.fitp_csc0_en;
  assign seg_enable[SEG_PQ] = seg_cfg[SEG_PQ].ctrl.fitp_lut_en;
  assign seg_enable[SEG_ICTCP] = seg_cfg[SEG_ICTCP].ctrl.fitp_csc1_en;
  assign seg_enable[SEG_TONE] = seg_cfg[SEG_TONE].ctrl.tone_map_en;
  assign seg_enable[SEG_LMS_BACK] = seg_cfg[SEG_LMS_BACK].ctrl.bitp_csc0_en;
  assign seg_enable[SEG_LINEAR] = seg_cfg[SEG_LINEAR].ctrl.bitp_lut_en;
  // The last stage always rounds to FP16, so its own matrix does the bypass.
  assign seg_enable[SEG_RGB] = 1'b1;

  // -------------------------------------------------------------------------
  // Arithmetic
  // -------------------------------------------------------------------------
  localparam int unsigned LatYuv = MAT_FIXED_LATENCY;
  localparam int unsigned LatEotf = LUT_LATENCY;
  localparam int unsigned LatDomain = 7;
  localparam int unsigned LatLms = MAT_FLOAT_LATENCY;
  localparam int unsigned LatPq = LUT_LATENCY;
  localparam int unsigned LatIctcp = MAT_FIXED_LATENCY;
  localparam int unsigned LatTone = TONE_LATENCY;
  localparam int unsigned LatLmsBack = MAT_FIXED_LATENCY;
  localparam int unsigned LatLinear = LUT_LATENCY;
  localparam int unsigned LatRgb = MAT_FLOAT_LATENCY;
  localparam int unsigned Latency[Segments] = '{
      LatYuv,
      LatEotf,
      LatDomain,
      LatLms,
      LatPq,
      LatIctcp,
      LatTone,
      LatLmsBack,
      LatLinear,
      LatRgb
  };

  // LUT settings of the items entering the LUT stages
  afl_lut_set_t eotf_set;
  afl_lut_set_t bitp_set;

  always_comb begin
    eotf_set = '0;
    eotf_set.mirror = seg_cfg[SEG_EOTF].eotf.mirror;
    eotf_set.interp = seg_cfg[SEG_EOTF].eotf.interp;
    eotf_set.direct = seg_cfg[SEG_EOTF].eotf.lut_mode == 2'd1;
    eotf_set.direct_round = seg_cfg[SEG_EOTF].eotf.direct_round;
    eotf_set.last = last_index({1'b0, seg_cfg[SEG_EOTF].eotf.valid_entries}, 11'd512);
    bitp_set = '0;
    bitp_set.mirror = seg_cfg[SEG_LINEAR].bitp.mirror;
    bitp_set.interp = seg_cfg[SEG_LINEAR].bitp.interp;
    bitp_set.last = 11'd512;
    bitp_set.scaling = seg_cfg[SEG_LINEAR].bitp.tfsel == 2'd2;
    bitp_set.scale = seg_cfg[SEG_LINEAR].bitp.fp_scale;
  end

  // Slot settings of the items leaving the arithmetic
  logic [1:0] pre_mode[Segments];
  logic seg_cfg_domain_eotf;
  logic pre_rgb_en;

  for (genvar k = 0; k < Segments; k++) begin : g_pre_cfg
    assign pre_mode[k] = slot_q[pre_side[k].quad.slot[SlotIndexW-1:0]].ctrl.fp16_mode;
  end
  assign seg_cfg_domain_eotf = slot_q[pre_side[SEG_DOMAIN].quad.slot[SlotIndexW-1:0]].ctrl.eotf_en;
  assign pre_rgb_en = slot_q[pre_side[SEG_RGB].quad.slot[SlotIndexW-1:0]].ctrl.bitp_csc1_en;

  // LMS to RGB noise thresholds of every slot, as FP16 magnitudes
  logic [NUM_SLOTS-1:0][14:0] rgb_threshold_q;
  logic [14:0] pre_rgb_threshold;

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      rgb_threshold_q[s] <= noise_threshold_fp16(slot_q[s].bitp.noise_threshold);
    end
  end

  assign pre_rgb_threshold = rgb_threshold_q[pre_side[SEG_RGB].quad.slot[SlotIndexW-1:0]];

  logic [PPC-1:0][2:0][31:0] lms_raw;
  logic [PPC-1:0][2:0][31:0] rgb_raw;
  logic [PPC-1:0][2:0][15:0] rgb_quiet;

  for (genvar lane = 0; lane < PPC; lane++) begin : g_lane
    logic [2:0][CODE_W-1:0] yuv_in;
    logic [2:0][CODE_W-1:0] yuv_out;
    logic [2:0][P_W-1:0] ictcp_in;
    logic [2:0][P_W-1:0] ictcp_out;
    logic [2:0][P_W-1:0] tone_in;
    logic [2:0][P_W-1:0] tone_out;
    logic [2:0][P_W-1:0] back_in;
    logic [2:0][P_W-1:0] back_out;
    logic [2:0][31:0] lms_in;
    logic [2:0][31:0] rgb_in;
    logic [3:0][15:0] domain_fp16;

    // Matrix copies of this lane. Every lane loads its own copy of the
    // matrices as seg_cfg is loaded, so a coefficient bit drives one lane's
    // products instead of four. keep holds the copies apart through
    // synthesis.
    (* keep *) afl_mat34_t yuv_matrix_q;
    (* keep *) afl_mat34_t lms_matrix_q;
    (* keep *) afl_mat34_t ictcp_matrix_q;
    (* keep *) afl_mat34_t back_matrix_q;
    (* keep *) afl_mat34_t rgb_matrix_q;

    always_ff @(posedge clk) begin
      if (advance) begin
        yuv_matrix_q   <= slot_q[entering_slot[SEG_YUV][SlotIndexW-1:0]].fmt_mat;
        lms_matrix_q   <= slot_q[entering_slot[SEG_LMS][SlotIndexW-1:0]].fitp_csc0;
        ictcp_matrix_q <= slot_q[entering_slot[SEG_ICTCP][SlotIndexW-1:0]].fitp_csc1;
        back_matrix_q  <= slot_q[entering_slot[SEG_LMS_BACK][SlotIndexW-1:0]].bitp_csc0;
        rgb_matrix_q   <= slot_q[entering_slot[SEG_RGB][SlotIndexW-1:0]].bitp_csc1;
      end
    end

    for (genvar c = 0; c < 3; c++) begin : g_channel
      // PQ settings of this lane and channel. The normalization goes straight
      // into the lane's first products, so each PQ lane loads its own copy as
      // the item enters, and keep holds the copies apart.
      (* keep *) afl_lut_set_t fitp_set_q;

      always_ff @(posedge clk) begin
        if (advance) begin
          // Only the PQ settings are read.
          /* verilator lint_off UNUSEDSIGNAL */
          afl_slot_cfg_t entering;
          /* verilator lint_on UNUSEDSIGNAL */
          entering = slot_q[entering_slot[SEG_PQ][SlotIndexW-1:0]];
          fitp_set_q <= '0;
          fitp_set_q.mirror <= entering.fitp.mirror;
          fitp_set_q.interp <= entering.fitp.interp;
          fitp_set_q.last <= 11'd512;
          fitp_set_q.norm <= entering.fitp_fp_norm;
          fitp_set_q.scaling <= entering.fitp.tfsel == 2'd2;
        end
      end

      assign yuv_in[c] = seg_value[SEG_YUV][lane][c][CODE_W-1:0];
      assign computed[SEG_YUV][lane][c] = 32'($signed(yuv_out[c]));
      assign ictcp_in[c] = seg_value[SEG_ICTCP][lane][c][P_W-1:0];
      assign computed[SEG_ICTCP][lane][c] = 32'($signed(ictcp_out[c]));
      assign tone_in[c] = seg_value[SEG_TONE][lane][c][P_W-1:0];
      assign computed[SEG_TONE][lane][c] = 32'($signed(tone_out[c]));
      assign back_in[c] = seg_value[SEG_LMS_BACK][lane][c][P_W-1:0];
      assign computed[SEG_LMS_BACK][lane][c] = 32'($signed(back_out[c]));
      assign lms_in[c] = seg_value[SEG_LMS][lane][c];
      assign rgb_in[c] = seg_value[SEG_RGB][lane][c];

      // EOTF
      afl_lut_lane #(
          .ADDR     (LUT_ADDR_CODE16),
          .RESULT   (LUT_RESULT_FP32),
          .INTERVALS(512)
      ) u_eotf (
          .clk      (clk),
          .en       (advance),
          .in_value (seg_value[SEG_EOTF][lane][c]),
          .set      (eotf_set),
          .header   (eotf_header[seg_side[SEG_EOTF].quad.slot[SlotIndexW-1:0]][c]),
          .rd_addr  (eotf_rd_addr[lane][c]),
          .rd_data  (eotf_rd_data[lane][c]),
          .end_entry(eotf_end_entry[lane][c]),
          .out_value(computed[SEG_EOTF][lane][c])
      );

      // PQ
      afl_lut_lane #(
          .ADDR     (LUT_ADDR_LIGHT),
          .RESULT   (LUT_RESULT_P),
          .INTERVALS(512),
          .SCALING  (1'b1)
      ) u_pq (
          .clk      (clk),
          .en       (advance),
          .in_value (seg_value[SEG_PQ][lane][c]),
          .set      (fitp_set_q),
          .header   (fitp_header[c]),
          .rd_addr  (fitp_rd_addr[lane][c]),
          .rd_data  (fitp_rd_data[lane][c]),
          .end_entry(fitp_end_entry[lane][c]),
          .out_value(computed[SEG_PQ][lane][c])
      );

      // Inverse PQ
      afl_lut_lane #(
          .ADDR     (LUT_ADDR_CODE24),
          .RESULT   (LUT_RESULT_FP32),
          .INTERVALS(512),
          .SCALING  (1'b1)
      ) u_inverse_pq (
          .clk      (clk),
          .en       (advance),
          .in_value (seg_value[SEG_LINEAR][lane][c]),
          .set      (bitp_set),
          .header   (bitp_header[c]),
          .rd_addr  (bitp_rd_addr[lane][c]),
          .rd_data  (bitp_rd_data[lane][c]),
          .end_entry(bitp_end_entry[lane][c]),
          .out_value(computed[SEG_LINEAR][lane][c])
      );
    end

    // YUV to RGB
    afl_mat34_fixed #(
        .W(CODE_W)
    ) u_yuv (
        .clk      (clk),
        .en       (advance),
        .enable   (1'b1),
        .matrix   (yuv_matrix_q),
        .in_value (yuv_in),
        .out_value(yuv_out)
    );
    assign computed[SEG_YUV][lane][3]  = '0;
    assign computed[SEG_EOTF][lane][3] = '0;

    // Domain change: codes to FP16, held as FP32
    for (genvar c = 0; c < 4; c++) begin : g_domain
      afl_fp16_from_code u_convert (
          .clk  (clk),
          .en   (advance),
          .code (seg_value[SEG_DOMAIN][lane][c][CODE_W-1:0]),
          .value(domain_fp16[c])
      );
    end

    always_comb begin
      /* verilator lint_off UNUSEDSIGNAL */
      side_t side;
      /* verilator lint_on UNUSEDSIGNAL */
      side = pre_side[SEG_DOMAIN];
      for (int c = 0; c < 3; c++) begin
        if (side.fp16_source) begin
          computed[SEG_DOMAIN][lane][c] = fp16_to_fp32(pre_value[SEG_DOMAIN][lane][c][15:0]);
        end else if (seg_cfg_domain_eotf) begin
          computed[SEG_DOMAIN][lane][c] = pre_value[SEG_DOMAIN][lane][c];
        end else begin
          computed[SEG_DOMAIN][lane][c] = fp16_to_fp32(domain_fp16[c]);
        end
      end
      computed[SEG_DOMAIN][lane][3] = side.fp16_source ?
          {16'd0, pre_value[SEG_DOMAIN][lane][3][15:0]} : {16'd0, domain_fp16[3]};
    end

    // RGB to LMS
    afl_mat34_float #(
        .OUT_FP16(1'b0)
    ) u_lms (
        .clk      (clk),
        .en       (advance),
        .enable   (1'b1),
        .matrix   (lms_matrix_q),
        .in_value (lms_in),
        .out_value(lms_raw[lane])
    );

    for (genvar c = 0; c < 3; c++) begin : g_lms_handle
      assign computed[SEG_LMS][lane][c] = fp32_handle(lms_raw[lane][c], pre_mode[SEG_LMS]);
    end
    assign computed[SEG_LMS][lane][3] = '0;
    assign computed[SEG_PQ][lane][3]  = '0;

    // L'M'S' to ICtCp
    afl_mat34_fixed #(
        .W(P_W)
    ) u_ictcp (
        .clk      (clk),
        .en       (advance),
        .enable   (1'b1),
        .matrix   (ictcp_matrix_q),
        .in_value (ictcp_in),
        .out_value(ictcp_out)
    );
    assign computed[SEG_ICTCP][lane][3] = '0;

    // Tone map
    afl_in_color_tone u_tone (
        .clk        (clk),
        .en         (advance),
        .enable     (1'b1),
        .tone       (seg_cfg[SEG_TONE].tm),
        .slot_tone  (slot_tone),
        .slot       (seg_side[SEG_TONE].quad.slot[SlotIndexW-1:0]),
        .gap_inverse(gap_inverse[seg_side[SEG_TONE].quad.slot[SlotIndexW-1:0]]),
        .header     (tone_header[seg_side[SEG_TONE].quad.slot[SlotIndexW-1:0]]),
        .in_value   (tone_in),
        .rd_addr    (tone_rd_addr[lane]),
        .rd_data    (tone_rd_data[lane]),
        .end_entry  (tone_end_entry[lane]),
        .out_value  (tone_out)
    );
    assign computed[SEG_TONE][lane][3] = '0;

    // ICtCp to L'M'S'
    afl_mat34_fixed #(
        .W(P_W)
    ) u_back (
        .clk      (clk),
        .en       (advance),
        .enable   (1'b1),
        .matrix   (back_matrix_q),
        .in_value (back_in),
        .out_value(back_out)
    );
    assign computed[SEG_LMS_BACK][lane][3] = '0;
    assign computed[SEG_LINEAR][lane][3]   = '0;

    // LMS to RGB, and FP16 rounding of everything else
    afl_mat34_float #(
        .OUT_FP16  (1'b1),
        .WIDE_INPUT(1'b1)
    ) u_rgb (
        .clk      (clk),
        .en       (advance),
        .enable   (seg_cfg[SEG_RGB].ctrl.bitp_csc1_en),
        .matrix   (rgb_matrix_q),
        .in_value (rgb_in),
        .out_value(rgb_raw[lane])
    );

    for (genvar c = 0; c < 3; c++) begin : g_rgb_handle
      assign rgb_quiet[lane][c] = rgb_raw[lane][c][14:0] < pre_rgb_threshold ? '0 :
          rgb_raw[lane][c][15:0];
      assign computed[SEG_RGB][lane][c] = pre_rgb_en ? {16'd0, fp16_handle(
          rgb_quiet[lane][c], pre_mode[SEG_RGB]
      )} : {16'd0, rgb_raw[lane][c][15:0]};
    end
    assign computed[SEG_RGB][lane][3] = '0;
  end

  // Stage shells
  for (genvar k = 0; k < Segments; k++) begin : g_segment
    afl_in_color_stage #(
        .SIDE_W    (SideW),
        .LATENCY   (Latency[k]),
        .ALPHA     (k == SEG_DOMAIN),
        .FP16_ALPHA(k > SEG_DOMAIN),
        .RAM       (Latency[k] >= RamLatency)
    ) u_stage (
        .clk       (clk),
        .rst_n     (rst_n),
        .en        (advance),
        .in_valid  (seg_valid[k]),
        .in_side   (seg_side[k]),
        .in_value  (seg_value[k]),
        .in_enable (seg_enable[k]),
        .computed  (computed[k]),
        .pre_valid (pre_valid[k]),
        .pre_side  (pre_side[k]),
        .pre_enable(pre_enable[k]),
        .pre_value (pre_value[k]),
        .out_valid (seg_valid[k+1]),
        .out_side  (seg_side[k+1]),
        .out_value (seg_value[k+1])
    );
  end

  // -------------------------------------------------------------------------
  // FP16 warnings of the enabled matrices, lanes that carry pixels
  // -------------------------------------------------------------------------
  afl_fp16_warn_t lms_warn;
  afl_fp16_warn_t rgb_warn;
  afl_fp16_warn_t lms_warn_q;
  afl_fp16_warn_t rgb_warn_q;

  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    side_t lms_side;
    side_t rgb_side;
    /* verilator lint_on UNUSEDSIGNAL */
    lms_side = pre_side[SEG_LMS];
    rgb_side = pre_side[SEG_RGB];
    lms_warn = '0;
    rgb_warn = '0;
    for (int lane = 0; lane < PPC; lane++) begin
      for (int c = 0; c < 3; c++) begin
        logic [31:0] lms_value;
        logic [15:0] rgb_value;
        logic lms_inf;
        logic rgb_inf;
        lms_value = lms_raw[lane][c];
        rgb_value = rgb_quiet[lane][c];
        lms_inf   = afl_fp16_pkg::fp32_is_inf(lms_value[30:0]);
        rgb_inf   = afl_fp16_pkg::fp16_is_inf(rgb_value[14:0]);
        if (pre_valid[SEG_LMS] && pre_enable[SEG_LMS] && lms_side.quad.lanes[lane] &&
            !lms_side.quad.fill[lane]) begin
          lms_warn.nan = lms_warn.nan | afl_fp16_pkg::fp32_is_nan(lms_value[30:0]);
          lms_warn.neg_inf = lms_warn.neg_inf | (lms_inf && lms_value[31]);
          lms_warn.pos_inf = lms_warn.pos_inf | (lms_inf && !lms_value[31]);
        end
        if (pre_valid[SEG_RGB] && pre_rgb_en && rgb_side.quad.lanes[lane] &&
            !rgb_side.quad.fill[lane]) begin
          rgb_warn.nan = rgb_warn.nan | afl_fp16_pkg::fp16_is_nan(rgb_value[14:0]);
          rgb_warn.neg_inf = rgb_warn.neg_inf | (rgb_inf && rgb_value[15]);
          rgb_warn.pos_inf = rgb_warn.pos_inf | (rgb_inf && !rgb_value[15]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lms_warn_q <= '0;
      rgb_warn_q <= '0;
    end else begin
      lms_warn_q <= advance ? lms_warn : '0;
      rgb_warn_q <= advance ? rgb_warn : '0;
    end
  end

  assign status.warn_fitp_csc0 = lms_warn_q;
  assign status.warn_bitp_csc1 = rgb_warn_q;

  // -------------------------------------------------------------------------
  // Output
  // -------------------------------------------------------------------------
  afl_quad_pix_t out_item;

  always_comb begin
    out_item.quad = seg_side[Segments].quad;
    for (int lane = 0; lane < PPC; lane++) begin
      for (int c = 0; c < 4; c++) begin
        out_item.pixel[lane][c] = seg_value[Segments][lane][c][15:0];
      end
    end
  end

  afl_skid #(
      .WIDTH($bits(afl_quad_pix_t))
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (seg_valid[Segments]),
      .in_ready (advance),
      .in_data  (out_item),
      .out_valid(quad_out.valid),
      .out_ready(quad_out.ready),
      .out_data (quad_out.data)
  );

endmodule
