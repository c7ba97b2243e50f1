// Build parameters, named widths, descriptor layout and shared types
package afl_pkg;

  // -------------------------------------------------------------------------
  // Builds
  // -------------------------------------------------------------------------
`ifdef AFL_BUILD_SMALL
  localparam bit BUILD_SMALL = 1'b1;
`else
  localparam bit BUILD_SMALL = 1'b0;
`endif

  localparam int unsigned NUM_SLOTS = BUILD_SMALL ? 4 : 8;
  localparam int unsigned PPC = BUILD_SMALL ? 2 : 4;
  localparam int unsigned AXI_DW = BUILD_SMALL ? 128 : 256;
  localparam int unsigned AXI_STRB_W = AXI_DW / 8;
  localparam bit HAS_TNR = !BUILD_SMALL;
  localparam bit HAS_MESH = !BUILD_SMALL;
  localparam int unsigned CACHE_KB = BUILD_SMALL ? 32 : 64;
  localparam int unsigned TRACKER_ENTRIES = BUILD_SMALL ? 16 : 32;

  // -------------------------------------------------------------------------
  // Widths
  // -------------------------------------------------------------------------
  localparam int unsigned ADDR_W = 40;
  localparam int unsigned ARID_W = 9;
  localparam int unsigned AWID_W = 4;
  localparam int unsigned APB_AW = 12;
  localparam int unsigned APB_DW = 32;
  localparam int unsigned COORD_W = 16;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned DESC_SLOTS = 8;
  localparam int unsigned PLANES = 3;
  localparam int unsigned PLANE_W = 2;
  localparam int unsigned SURF_ID_W = 5;
  localparam int unsigned COMP_W = 16;
  localparam int unsigned FP16_W = 16;
  localparam int unsigned PPC_W = $clog2(PPC);

  localparam int unsigned TILE_W = 64;
  localparam int unsigned TILE_H = 32;
  localparam int unsigned TILE_X_BITS = 6;
  localparam int unsigned TILE_Y_BITS = 5;

  localparam int unsigned WORD_BYTES = 32;
  localparam int unsigned WORD_W = WORD_BYTES * 8;
  localparam int unsigned LINE_BYTES = 256;
  localparam int unsigned CACHE_BANKS = 16;
  localparam int unsigned CACHE_SETS = 16;
  localparam int unsigned CACHE_BANK_DEPTH = CACHE_KB * 1024 / (CACHE_BANKS * WORD_BYTES);
  localparam int unsigned CACHE_WAYS = CACHE_BANK_DEPTH / 8;

  localparam int unsigned FP_COLS = 8;
  localparam int unsigned FP_ROWS = 5;
  localparam int unsigned FP_PIXELS = FP_COLS * FP_ROWS;
  localparam int unsigned FP_PIXEL_BYTES = 8;
  localparam int unsigned FP_DATA_W = FP_PIXELS * FP_PIXEL_BYTES * 8;

  // Opaque record that rides with each footprint request through the cache;
  // the geometry engine and resampler define its contents in afl_src_pkg.
  localparam int unsigned FP_REC_W = 192;

  localparam int unsigned MAX_BURST_BYTES = 256;
  localparam int unsigned WR_OUTSTANDING = 16;
  localparam int unsigned DOORBELL_DEPTH = 4;
  localparam int unsigned PASS_CREDITS = 8;

  // Read client ids in arid[7:4] when arid[8] is set
  localparam int unsigned RD_CLIENT_W = 4;
  localparam int unsigned RD_TAG_W = 4;
  typedef enum logic [RD_CLIENT_W-1:0] {
    RD_CLIENT_FRONTEND  = 4'd0,
    RD_CLIENT_MESH      = 4'd1,
    RD_CLIENT_TNR_PREV  = 4'd2,
    RD_CLIENT_TNR_ALPHA = 4'd3,
    RD_CLIENT_TNR_APRON = 4'd4
  } afl_rd_client_e;
  localparam int unsigned RD_CLIENTS = 5;

  // Write clients of the write DMA
  typedef enum logic [1:0] {
    WR_CLIENT_OUT   = 2'd0,
    WR_CLIENT_TNR   = 2'd1,
    WR_CLIENT_ALPHA = 2'd2
  } afl_wr_client_e;
  localparam int unsigned WR_CLIENTS = 3;

  // -------------------------------------------------------------------------
  // Enums of the processing model (codes as in the VIC 5.1 configuration
  // types header, except where noted in the interface specification)
  // -------------------------------------------------------------------------
  typedef enum logic [9:0] {
    FMT_A8B8G8R8 = 10'd31,
    FMT_A8R8G8B8 = 10'd32,
    FMT_B8G8R8A8 = 10'd33,
    FMT_R8G8B8A8 = 10'd34,
    FMT_A2R10G10B10 = 10'd40,
    FMT_Y8_UV8_444 = 10'd61,
    FMT_Y8_UV8_422 = 10'd63,
    FMT_Y8_UV8_420 = 10'd67,
    FMT_Y8_U8_V8_444 = 10'd69,
    FMT_Y8_U8_V8_422 = 10'd70,
    FMT_Y8_U8_V8_420 = 10'd72,
    FMT_Y10_UV10_444 = 10'd75,
    FMT_Y10_UV10_422 = 10'd77,
    FMT_Y10_UV10_420 = 10'd81,
    FMT_Y10_U10_V10_444 = 10'd83,
    FMT_Y10_U10_V10_422 = 10'd84,
    FMT_Y10_U10_V10_420 = 10'd86,
    FMT_Y12_UV12_444 = 10'd92,
    FMT_Y12_UV12_422 = 10'd94,
    FMT_Y12_UV12_420 = 10'd98,
    FMT_Y12_U12_V12_444 = 10'd100,
    FMT_Y12_U12_V12_422 = 10'd101,
    FMT_Y12_U12_V12_420 = 10'd103,
    FMT_Y16_VU16_444 = 10'd116,
    FMT_Y16_VU16_422 = 10'd117,
    FMT_Y16_VU16_420 = 10'd118,
    FMT_FP16_RGBA = 10'd121,
    FMT_Y16_U16_V16_420 = 10'd125,
    FMT_Y16_U16_V16_444 = 10'd126,
    FMT_Y16_U16_V16_422 = 10'd128
  } afl_format_e;

  typedef enum logic [2:0] {
    LINE_32X8  = 3'd0,
    LINE_64X4  = 3'd1,
    LINE_128X2 = 3'd2,
    LINE_256X1 = 3'd3
  } afl_line_shape_e;

  typedef enum logic [1:0] {
    GEO_RESERVED = 2'd0,
    GEO_SCALE    = 2'd1,
    GEO_IPT      = 2'd2,
    GEO_MESH     = 2'd3
  } afl_geo_mode_e;

  typedef enum logic [1:0] {
    FILTER_POLYPHASE = 2'd0,
    FILTER_LDC       = 2'd1,
    FILTER_CONV2D    = 2'd2,
    FILTER_RESERVED  = 2'd3
  } afl_filter_mode_e;

  typedef enum logic [1:0] {
    FILTER_1TAP  = 2'd0,
    FILTER_2TAP  = 2'd1,
    FILTER_5TAP  = 2'd2,
    FILTER_10TAP = 2'd3
  } afl_filter_len_e;

  // Taps of a filter length
  function automatic logic [3:0] filter_taps(input afl_filter_len_e length);
    case (length)
      FILTER_2TAP: return 4'd2;
      FILTER_5TAP: return 4'd5;
      FILTER_10TAP: return 4'd10;
      default: return 4'd1;
    endcase
  endfunction

  typedef enum logic [1:0] {
    FP16_KEEP     = 2'd0,
    FP16_SET_ZERO = 2'd1,
    FP16_CLIP     = 2'd2,
    FP16_RESERVED = 2'd3
  } afl_fp16_mode_e;

  typedef enum logic [1:0] {
    BIT_PAD_AUTO     = 2'd0,
    BIT_PAD_ZERO     = 2'd1,
    BIT_PAD_MSB      = 2'd2,
    BIT_PAD_RESERVED = 2'd3
  } afl_bit_pad_e;

  typedef enum logic [1:0] {
    ROUND_TRUNC = 2'd0,
    ROUND_RHAFZ = 2'd1,
    ROUND_RHTE  = 2'd2,
    ROUND_SR    = 2'd3
  } afl_round_e;

  typedef enum logic [2:0] {
    ALPHA_FILL_OPAQUE       = 3'd0,
    ALPHA_FILL_BACKGROUND   = 3'd1,
    ALPHA_FILL_DESTINATION  = 3'd2,
    ALPHA_FILL_COMPOSITED   = 3'd4,
    ALPHA_FILL_SOURCE_ALPHA = 3'd5
  } afl_alpha_fill_e;

  typedef enum logic [2:0] {
    OUTHUB_OCSC0 = 3'd0,
    OUTHUB_OETF  = 3'd2,
    OUTHUB_OCSC1 = 3'd3
  } afl_outhub_e;

  typedef enum logic [2:0] {
    SRC_FACT_C_K1               = 3'd0,
    SRC_FACT_C_K1_TIMES_DST     = 3'd1,
    SRC_FACT_C_NEG_K1_TIMES_DST = 3'd2,
    SRC_FACT_C_K1_TIMES_SRC     = 3'd3,
    SRC_FACT_C_ZERO             = 3'd4
  } afl_src_fact_c_e;

  typedef enum logic [2:0] {
    DST_FACT_C_K1               = 3'd0,
    DST_FACT_C_K2               = 3'd1,
    DST_FACT_C_K1_TIMES_DST     = 3'd2,
    DST_FACT_C_NEG_K1_TIMES_DST = 3'd3,
    DST_FACT_C_NEG_K1_TIMES_SRC = 3'd4,
    DST_FACT_C_ZERO             = 3'd5,
    DST_FACT_C_ONE              = 3'd6
  } afl_dst_fact_c_e;

  typedef enum logic [2:0] {
    SRC_FACT_A_K1               = 3'd0,
    SRC_FACT_A_K2               = 3'd1,
    SRC_FACT_A_NEG_K1_TIMES_DST = 3'd2,
    SRC_FACT_A_ZERO             = 3'd3
  } afl_src_fact_a_e;

  typedef enum logic [2:0] {
    DST_FACT_A_K2               = 3'd0,
    DST_FACT_A_NEG_K1_TIMES_SRC = 3'd1,
    DST_FACT_A_ZERO             = 3'd2,
    DST_FACT_A_ONE              = 3'd3
  } afl_dst_fact_a_e;

  // Job status
  typedef enum logic [1:0] {
    END_DONE       = 2'd0,
    END_CONFIG_ERR = 2'd1,
    END_BUS_ERR    = 2'd2,
    END_ABORTED    = 2'd3
  } afl_end_state_e;

  typedef enum logic [7:0] {
    ERR_NONE          = 8'h00,
    ERR_DESC_BUS      = 8'h01,
    ERR_TABLE_BUS     = 8'h02,
    ERR_READ_BUS      = 8'h03,
    ERR_WRITE_BUS     = 8'h04,
    ERR_RESERVED_ENUM = 8'h10,
    ERR_FORMAT        = 8'h11,
    ERR_TARGET_RECT   = 8'h12,
    ERR_SUBFRAME_RECT = 8'h13,
    ERR_DEST_RECT     = 8'h14,
    ERR_SOURCE_RECT   = 8'h15,
    ERR_IMAGE_SIZE    = 8'h16,
    ERR_ODD_CORNER    = 8'h17,
    ERR_LINE_SHAPE    = 8'h18,
    ERR_FEATURE       = 8'h19,
    ERR_SCALE_STEP    = 8'h1A,
    ERR_CONV_RATIO    = 8'h1B,
    ERR_ALPHA_FILL    = 8'h1C,
    ERR_TNR_CONFIG    = 8'h1D,
    ERR_CLEAR_RECT    = 8'h1E,
    ERR_FP16_FILTER   = 8'h1F,
    ERR_ALIGNMENT     = 8'h20,
    ERR_MESH_CONFIG   = 8'h21,
    ERR_COLOR_CHAIN   = 8'h22,
    ERR_FILTER_TAPS   = 8'h23
  } afl_err_code_e;

  // FP16 warning stages, bit index of WARN is 3 x stage + kind
  typedef enum logic [2:0] {
    WARN_UNPACK    = 3'd0,
    WARN_FITP_CSC0 = 3'd1,
    WARN_BITP_CSC1 = 3'd2,
    WARN_BLENDER   = 3'd3,
    WARN_OCSC0     = 3'd4,
    WARN_OUTPUT    = 3'd5
  } afl_warn_stage_e;
  localparam int unsigned WARN_STAGES = 6;

  // {NaN, negative Inf, positive Inf}
  typedef struct packed {
    logic nan;
    logic neg_inf;
    logic pos_inf;
  } afl_fp16_warn_t;

  // -------------------------------------------------------------------------
  // Descriptor. Each struct lists its fields from the highest byte offset
  // down, so its bits equal the little-endian memory image of the section
  // (struct bit 8 x n + b is bit b of byte n).
  // -------------------------------------------------------------------------
  typedef logic [63:0] afl_addr64_t;
  typedef logic [11:0][31:0] afl_mat34_t;  // S5.16, element 4 x row + column

  typedef struct packed {
    logic [15:0] bottom;
    logic [15:0] top;
    logic [15:0] right;
    logic [15:0] left;
  } afl_rect16_t;

  typedef struct packed {
    logic [31:0] bottom;
    logic [31:0] top;
    logic [31:0] right;
    logic [31:0] left;
  } afl_rect_u14p16_t;

  // Header, 64 bytes at 0x000
  typedef struct packed {
    logic [479:0] rsvd_04;
    logic [31:0]  job_tag;
  } afl_desc_header_t;

  // Output, 256 bytes at 0x040
  typedef struct packed {
    logic [15:0]    rsvd_16;
    logic           keep_masked;
    logic           subframe_en;
    logic           wr_disable;
    logic           clamp_en;
    afl_fp16_mode_e fp16_mode;
    afl_round_e     round_mode;
    logic           input_u16;
    logic           rsvd_6;
    logic           ocsc1_en;
    logic           oetf_en;
    logic           ocsc0_en;
    logic           transpose;
    logic           flip_y;
    logic           flip_x;
  } afl_out_ctrl_t;

  typedef struct packed {
    logic [17:0] rsvd_14;
    logic [1:0]  chroma_loc_v;
    logic [1:0]  chroma_loc_h;
    afl_format_e pixel_format;
  } afl_fmt_t;

  typedef struct packed {
    logic [24:0]     rsvd_7;
    logic [3:0]      fill_slot;
    afl_alpha_fill_e fill_mode;
  } afl_alpha_fill_t;

  typedef struct packed {
    logic [15:0] b;
    logic [15:0] g;
    logic [15:0] r;
    logic [15:0] a;
  } afl_color_t;

  typedef struct packed {
    logic [16:0] rsvd_15;
    logic [5:0]  noise_threshold;
    logic        direct_round;
    logic [3:0]  rsvd_4;
    logic        mirror;
    logic        interp;
    logic [1:0]  lut_mode;
  } afl_oetf_cfg_t;

  typedef struct packed {
    logic [15:0] b_max;
    logic [15:0] b_min;
    logic [15:0] g_max;
    logic [15:0] g_min;
    logic [15:0] r_max;
    logic [15:0] r_min;
  } afl_clamp_t;

  typedef struct packed {
    logic [22:0] rsvd_9;
    afl_outhub_e tnr_src;
    logic [2:0]  rsvd_3;
    afl_outhub_e outg_src;
  } afl_outhub_t;

  typedef struct packed {
    logic [22:0] rsvd_9;
    logic [2:0]  alpha;
    logic [2:0]  tnr;
    logic [2:0]  out;
  } afl_wr_weight_t;

  typedef struct packed {
    logic [127:0]     rsvd_f0;
    afl_addr64_t      bitp_curve_addr;
    afl_addr64_t      fitp_curve_addr;
    afl_addr64_t      oetf_curve_addr;
    logic [15:0]      chroma_hpad;
    logic [15:0]      chroma_wpad;
    logic [2:0][31:0] plane_pitch;
    logic [2:0][63:0] plane_addr;
    logic [31:0]      rsvd_ac;
    afl_wr_weight_t   weight;
    afl_outhub_t      hub;
    afl_rect16_t      subframe;
    afl_clamp_t       clamp;
    afl_mat34_t       ocsc1;
    afl_mat34_t       ocsc0;
    logic [15:0]      rsvd_2e;
    logic [15:0]      random_seed;
    logic [31:0]      oetf_fp_norm;
    afl_oetf_cfg_t    oetf;
    afl_color_t       background;
    afl_alpha_fill_t  alpha;
    logic [15:0]      luma_hpad;
    logic [15:0]      luma_wpad;
    logic [15:0]      img_height;
    logic [15:0]      img_width;
    afl_rect16_t      target;
    afl_fmt_t         fmt;
    afl_out_ctrl_t    ctrl;
  } afl_out_cfg_t;

  // TNR, 384 bytes at 0x180
  typedef struct packed {
    logic [20:0] rsvd_11;
    logic        power_save_8b;
    logic        legacy;
    logic        fast_recover;
    logic        alpha_clip;
    logic        alpha_temp_restrict;
    logic        alpha_smooth;
    logic        bilateral_domain;
    logic        bilateral_range;
    logic        beta_blend;
    logic        alpha_blend;
    logic        enable;
  } afl_tnr_ctrl_t;

  typedef struct packed {
    logic [5:0]   rsvd_26;
    logic         beta_round;
    logic         alpha_round;
    logic [1:0]   chroma_loc_v;
    logic [1:0]   chroma_loc_h;
    afl_round_e   round_mode;
    afl_bit_pad_e bit_pad_mode;
    logic [5:0]   rsvd_10;
    afl_format_e  pixel_format;
  } afl_tnr_out_t;

  typedef struct packed {
    logic [19:0] rsvd_12;
    logic [5:0]  multiplier;
    logic [5:0]  weight_luma;
  } afl_tnr_sad_t;

  typedef struct packed {
    logic [9:0]  rsvd_118;
    logic [10:0] min_chroma;
    logic [10:0] max_chroma;
    logic [9:0]  rsvd_86;
    logic [10:0] min_luma;
    logic [10:0] max_luma;
    logic [9:0]  rsvd_22;
    logic [10:0] scale_iir;
    logic [10:0] temp_inc_cap;
  } afl_tnr_alpha_t;

  typedef struct packed {
    logic [20:0] rsvd_75;
    logic [10:0] step;
    logic [9:0]  rsvd_54;
    logic [10:0] x2;
    logic [10:0] x1;
    logic [9:0]  rsvd_22;
    logic [10:0] min;
    logic [10:0] max;
  } afl_tnr_beta_t;

  typedef struct packed {
    logic [23:0] rsvd_8;
    logic [3:0]  chroma;
    logic [3:0]  luma;
  } afl_tnr_range_shift_t;

  typedef struct packed {
    logic [63:0][7:0]     range_chroma;
    logic [63:0][7:0]     range_luma;
    logic [223:0]         rsvd_e4;
    logic [15:0]          chroma_hpad;
    logic [15:0]          chroma_wpad;
    logic [15:0]          luma_hpad;
    logic [15:0]          luma_wpad;
    logic [15:0]          rsvd_da;
    logic [8:0][15:0]     recover_lut;
    logic [31:0]          rsvd_c4;
    logic [31:0]          apron_pitch;
    afl_addr64_t          apron_addr;
    logic [31:0]          rsvd_b4;
    logic [31:0]          alpha_pitch;
    afl_addr64_t          prev_alpha_addr;
    afl_addr64_t          alpha_addr;
    logic [31:0]          rsvd_9c;
    logic [2:0][31:0]     prev_pitch;
    logic [2:0][63:0]     prev_addr;
    logic [31:0]          rsvd_74;
    logic [2:0][31:0]     plane_pitch;
    logic [2:0][63:0]     plane_addr;
    logic [79:0]          rsvd_46;
    logic [8:0][15:0]     alpha_lut;
    logic [11:0][7:0]     domain_coeff;
    afl_tnr_range_shift_t range_shift;
    afl_tnr_beta_t        beta;
    afl_tnr_alpha_t       alpha;
    afl_tnr_sad_t         sad;
    afl_tnr_out_t         out;
    afl_tnr_ctrl_t        ctrl;
  } afl_tnr_cfg_t;

  // Filter, 256 bytes at 0x300
  typedef struct packed {
    logic [36:0] rsvd_91;
    logic [11:0] thresh_high;
    logic [11:0] thresh_low;
    logic [2:0]  edge_enhance_en;
    logic [18:0] rsvd_45;
    logic [8:0]  adjust_factor;
    logic [3:0]  log2_coeff_sum;
  } afl_conv_cfg_t;

  typedef struct packed {
    logic [735:0]      rsvd_a4;
    logic [5:0][15:0]  conv_coeff;
    logic [67:0][15:0] ldc_coeff;
    afl_conv_cfg_t     conv;
    logic [30:0]       rsvd_01;
    logic              coef_override;
  } afl_filter_cfg_t;

  // Slot, 576 bytes at 0x400 + 0x240 x slot
  typedef struct packed {
    logic [2:0]       rsvd_29;
    logic             cups_8b_clamp;
    logic             src_mask_fill;
    afl_filter_mode_e filter_mode;
    afl_bit_pad_e     bit_pad_mode;
    logic             cups_coeff_override;
    logic             pxlg_clamp_mode;
    logic             cups_clamp_mode;
    logic             filter_bypass;
    afl_fp16_mode_e   fp16_mode;
    logic             sc_output_u16;
    logic             tone_map_en;
    logic             bitp_csc1_en;
    logic             bitp_lut_en;
    logic             bitp_csc0_en;
    logic             fitp_csc1_en;
    logic             fitp_lut_en;
    logic             fitp_csc0_en;
    logic             eotf_en;
    logic             fmt_mat_en;
    logic             ipt_mode;
    afl_geo_mode_e    geo_mode;
    logic             transpose;
    logic             flip_y;
    logic             flip_x;
    logic             enable;
  } afl_slot_ctrl_t;

  typedef struct packed {
    logic [8:0]      rsvd_23;
    afl_line_shape_e line_shape;
    logic [5:0]      rsvd_14;
    logic [1:0]      chroma_loc_v;
    logic [1:0]      chroma_loc_h;
    afl_format_e     pixel_format;
  } afl_slot_fmt_t;

  typedef struct packed {
    logic [3:0]      rsvd_28;
    logic [11:0]     detail_clamp;
    logic [3:0]      rsvd_12;
    logic [3:0]      frame_format;
    afl_filter_len_e chroma_length_x;
    afl_filter_len_e chroma_length_y;
    afl_filter_len_e length_x;
    afl_filter_len_e length_y;
  } afl_sclr_cfg_t;

  typedef struct packed {
    logic [15:0] chroma_detail;
    logic [15:0] chroma_noise;
    logic [15:0] detail;
    logic [15:0] noise;
  } afl_strength_t;

  typedef struct packed {
    logic [2:0] ver;
    logic [2:0] hor;
  } afl_mesh_space_t;

  typedef struct packed {
    logic [3:0]            rsvd_28;
    logic [1:0]            ver_region_num;
    logic [1:0]            hor_region_num;
    afl_mesh_space_t [3:0] space;
  } afl_mesh_cfg_t;

  typedef struct packed {
    logic [12:0] rsvd_19;
    logic        direct_round;
    logic [9:0]  valid_entries;
    logic [3:0]  rsvd_4;
    logic        mirror;
    logic        interp;
    logic [1:0]  lut_mode;
  } afl_eotf_cfg_t;

  typedef struct packed {
    logic [27:0] rsvd_4;
    logic [1:0]  tfsel;
    logic        mirror;
    logic        interp;
  } afl_fitp_cfg_t;

  typedef struct packed {
    logic [15:0] fp_scale;
    logic [5:0]  rsvd_10;
    logic [5:0]  noise_threshold;
    logic [1:0]  tfsel;
    logic        mirror;
    logic        interp;
  } afl_bitp_cfg_t;

  typedef struct packed {
    logic [5:0] rsvd_26;
    logic [7:0] threshold;
    logic [8:0] weight1;
    logic [8:0] weight0;
  } afl_tm_region_t;

  typedef struct packed {
    afl_tm_region_t ht;
    afl_tm_region_t mt;
    afl_tm_region_t lt;
    logic [15:0]    ht_start;
    logic [15:0]    mt_end;
    logic [15:0]    mt_start;
    logic [15:0]    lt_end;
    logic [10:0]    rsvd_21;
    logic [10:0]    valid_entries;
    logic [1:0]     cc_mode;
    logic [4:0]     rsvd_3;
    logic           interp;
    logic [1:0]     rsvd_0;
  } afl_tm_cfg_t;

  typedef struct packed {
    logic [11:0]     rsvd_116;
    logic            mask_a;
    logic            mask_b;
    logic            mask_g;
    logic            mask_r;
    logic            use_override_a;
    logic            use_override_b;
    logic            use_override_g;
    logic            use_override_r;
    afl_dst_fact_a_e dst_fact_a;
    afl_src_fact_a_e src_fact_a;
    afl_dst_fact_c_e dst_fact_c;
    afl_src_fact_c_e src_fact_c;
    logic [15:0]     override_b;
    logic [15:0]     override_g;
    logic [15:0]     override_r;
    logic [15:0]     override_a;
    logic [15:0]     k2;
    logic [15:0]     k1;
  } afl_blend_cfg_t;

  typedef struct packed {
    logic [17:0]      rsvd_14e;
    logic [13:0]      map_pitch;
    logic [1:0]       rsvd_11e;
    logic [13:0]      map_height;
    logic [1:0]       rsvd_0e;
    logic [13:0]      map_width;
    logic [3:0][15:0] region_height;
    logic [3:0][15:0] region_width;
    logic [30:0]      rsvd_01;
    logic             non_fixed_patch;
  } afl_ldc_cfg_t;

  typedef struct packed {
    logic [191:0]      rsvd_228;
    logic [31:0]       fitp_fp_norm;
    afl_ldc_cfg_t      ldc;
    logic [19:0][15:0] cups_coeff;
    afl_mat34_t        bitp_csc1;
    afl_mat34_t        bitp_csc0;
    afl_mat34_t        fitp_csc1;
    afl_mat34_t        fitp_csc0;
    afl_mat34_t        fmt_mat;
    afl_addr64_t       mesh_addr;
    afl_addr64_t       scaler_coeff_addr;
    afl_addr64_t       tone_curve_addr;
    afl_addr64_t       eotf_curve_addr;
    logic [31:0]       rsvd_cc;
    logic [2:0][31:0]  plane_pitch;
    logic [2:0][63:0]  plane_addr;
    logic [31:0]       rsvd_a4;
    logic [8:0][31:0]  persp;
    afl_blend_cfg_t    blend;
    afl_tm_cfg_t       tm;
    afl_bitp_cfg_t     bitp;
    afl_fitp_cfg_t     fitp;
    afl_eotf_cfg_t     eotf;
    afl_mesh_cfg_t     mesh;
    logic [31:0]       step_y;
    logic [31:0]       step_x;
    afl_strength_t     strength;
    afl_sclr_cfg_t     sclr;
    logic [15:0]       chroma_hpad;
    logic [15:0]       chroma_wpad;
    logic [15:0]       luma_hpad;
    logic [15:0]       luma_wpad;
    logic [15:0]       img_height;
    logic [15:0]       img_width;
    afl_rect16_t       dst_rect;
    afl_rect_u14p16_t  src_rect;
    logic [31:0]       rsvd_0c;
    afl_slot_fmt_t     fmt;
    logic [23:0]       rsvd_05;
    logic [7:0]        clear_rect_mask;
    afl_slot_ctrl_t    ctrl;
  } afl_slot_cfg_t;

  localparam int unsigned DESC_BYTES = 'h1600;
  localparam int unsigned DESC_BITS = DESC_BYTES * 8;
  localparam int unsigned DESC_WORDS = DESC_BYTES / WORD_BYTES;

  typedef struct packed {
    afl_slot_cfg_t [DESC_SLOTS-1:0] slot;
    afl_filter_cfg_t                filter;
    afl_tnr_cfg_t                   tnr;
    afl_rect16_t [7:0]              clear_rect;
    afl_out_cfg_t                   out;
    afl_desc_header_t               header;
  } afl_desc_t;

  // -------------------------------------------------------------------------
  // Tables written by the table loader
  // -------------------------------------------------------------------------
  typedef enum logic [2:0] {
    TABLE_EOTF   = 3'd0,  // per slot, 513 entries plus header
    TABLE_TONE   = 3'd1,  // per slot, 1,025 entries plus header
    TABLE_SCALER = 3'd2,  // per slot, 64 phase rows
    TABLE_OETF   = 3'd3,  // per job
    TABLE_FITP   = 3'd4,  // per job, PQ
    TABLE_BITP   = 3'd5   // per job, inverse PQ
  } afl_table_e;
  localparam int unsigned TABLE_INDEX_W = 11;
  localparam int unsigned TABLE_DATA_W = 64;

  // -------------------------------------------------------------------------
  // Pipeline payloads
  // -------------------------------------------------------------------------
  typedef logic [COORD_W-1:0] afl_coord_t;

  typedef struct packed {
    afl_coord_t x0;  // inclusive
    afl_coord_t y0;
    afl_coord_t x1;  // exclusive
    afl_coord_t y1;
  } afl_box_t;

  // One tile pass, from the tile scheduler
  typedef struct packed {
    afl_coord_t        tile_x;      // tile origin, composition coordinates
    afl_coord_t        tile_y;
    afl_box_t          tile_box;    // tile clipped to target and sub-frame
    afl_box_t          pass_box;    // tile_box clipped to the slot's destination
    logic [SLOT_W-1:0] slot;
    logic              background;  // no slot, tile drains as background
    logic              first;       // first pass of the tile
    logic              last;        // last pass of the tile
    logic              job_last;    // last pass of the job
  } afl_pass_t;

  // Destination quad of PPC pixels, carried to the blender
  typedef struct packed {
    afl_coord_t        x;           // composition x of lane 0, multiple of PPC in a row quad
    afl_coord_t        y;           // multiple of PPC in a column quad
    logic              column;      // column quad: lane l is pixel (x, y + l)
    logic [PPC-1:0]    lanes;       // pixels to blend
    logic [PPC-1:0]    fill;        // lanes outside the source, use override color
    logic [SLOT_W-1:0] slot;
    logic              pass_end;    // last item of the pass
    logic              tile_first;  // item belongs to the tile's first pass
    logic              tile_last;   // item belongs to the tile's last pass
    logic              job_last;    // item belongs to the job's last pass
    logic              background;
    afl_coord_t        tile_x;
    afl_coord_t        tile_y;
    afl_box_t          tile_box;
  } afl_quad_t;

  // Chroma upsampling of a YUV luma footprint: the kept chroma windows it
  // uses and where its columns and rows sit in them
  localparam int unsigned CUPS_LX_W = 9;
  localparam int unsigned CUPS_LY_W = 8;

  typedef struct packed {
    logic                        top;        // window of the upper chroma rows
    logic                        bottom;     // window five chroma rows further down
    logic signed [CUPS_LX_W-1:0] luma_x;     // column 0, relative to the top window
    logic signed [CUPS_LY_W-1:0] luma_y;     // row 0, relative to the top window
    logic [2:0]                  col_first;  // window columns inside the clamp box
    logic [2:0]                  col_last;
    logic [2:0]                  row_first;  // window rows inside the clamp box
    logic [2:0]                  row_last;
  } afl_cups_side_t;

  // Footprint request: an 8x5 window of one plane, clamped to the box
  typedef struct packed {
    afl_cups_side_t cups;
    logic nofetch;  // record only, no lookup and no data
    logic [SLOT_W-1:0] slot;
    logic [PLANE_W-1:0] plane;
    logic signed [COORD_W:0] x;  // window left column
    logic signed [COORD_W:0] y;  // window top row
    afl_box_t clamp;  // columns and rows outside are replaced by the nearest inside
    logic [FP_REC_W-1:0] rec;
  } afl_fp_req_t;

  // Footprint data: pixel (row r, column c) in bytes [8 x (8 r + c) +: bytes per pixel]
  typedef struct packed {
    logic [FP_DATA_W-1:0] data;
    afl_cups_side_t       cups;
    logic                 nofetch;
    logic [SLOT_W-1:0]    slot;
    logic [PLANE_W-1:0]   plane;
    logic [FP_REC_W-1:0]  rec;
  } afl_fp_data_t;

  // Components, in the order of the VIC 5.1 VSSLUT surface structure:
  // 0 R, Cr (V), 1 G, Y, 2 B, Cb (U), 3 A
  typedef logic [3:0][COMP_W-1:0] afl_pixel_t;

  // Source components from unpack to input color: a signed code (65535 means
  // 1.0) for fixed-point formats, the FP16 pattern in bits 15:0 for FP16
  localparam int unsigned SRC_COMP_W = 20;
  typedef logic [SRC_COMP_W-1:0] afl_comp_t;
  typedef afl_comp_t [3:0] afl_src_pixel_t;

  typedef struct packed {
    afl_src_pixel_t [FP_PIXELS-1:0] pixel;    // row major, 8 columns
    afl_fp16_warn_t [FP_PIXELS-1:0] special;  // FP16 specials before handling, strip segments only
    logic                           nofetch;
    logic [SLOT_W-1:0]              slot;
    logic [PLANE_W-1:0]             plane;
    logic [FP_REC_W-1:0]            rec;
  } afl_fp_comp_t;

  // A quad of pixels with its destination record
  typedef struct packed {
    afl_pixel_t [PPC-1:0] pixel;
    afl_quad_t            quad;
  } afl_quad_pix_t;

  // A quad of source components, resampler to input color
  typedef struct packed {
    afl_src_pixel_t [PPC-1:0] pixel;
    afl_quad_t                quad;
  } afl_src_quad_t;

  // 16-bit component to source component
  function automatic afl_src_pixel_t src_pixel_widen(input afl_pixel_t pixel);
    afl_src_pixel_t wide;
    for (int comp = 0; comp < 4; comp++) begin
      wide[comp] = {{(SRC_COMP_W - COMP_W) {1'b0}}, pixel[comp]};
    end
    return wide;
  endfunction

  // Source component to 16 bits: codes saturate to [0, 65535], FP16 keeps its pattern
  function automatic afl_pixel_t src_pixel_narrow(input afl_src_pixel_t wide, input logic fp16);
    afl_pixel_t pixel;
    for (int comp = 0; comp < 4; comp++) begin
      if (fp16 || wide[comp][SRC_COMP_W-1:COMP_W] == '0) begin
        pixel[comp] = wide[comp][COMP_W-1:0];
      end else begin
        pixel[comp] = wide[comp][SRC_COMP_W-1] ? '0 : '1;
      end
    end
    return pixel;
  endfunction

  // Drained pixel: FP16 RGBA and the fill alpha
  typedef struct packed {
    logic [FP16_W-1:0] fill_alpha;
    afl_pixel_t        color;
  } afl_drain_pixel_t;

  typedef struct packed {
    afl_coord_t     x;         // composition coordinates of lane 0
    afl_coord_t     y;
    logic           column;    // lanes run down a column (output transpose)
    logic [PPC-1:0] lanes;
    logic           tile_end;  // last quad of the tile
    logic           job_last;  // last quad of the job's last tile
  } afl_drain_pos_t;

  typedef struct packed {
    afl_drain_pixel_t [PPC-1:0] pixel;
    afl_drain_pos_t             pos;
  } afl_drain_t;

  // Output color tap to TNR: fixed-point components of the OETF or OCSC1 stage
  typedef struct packed {
    logic [PPC-1:0][2:0][COMP_W-1:0] pixel;
    afl_drain_pos_t                  pos;
  } afl_tnr_tap_t;

  // Write segment: up to one 32-byte word with byte enables
  typedef struct packed {
    logic [ADDR_W-1:0]     addr;   // 32-byte aligned
    logic [WORD_W-1:0]     data;
    logic [WORD_BYTES-1:0] strb;
    logic                  fence;  // completion of everything up to here is reported
  } afl_wr_seg_t;

  // Cache line fill request to the read DMA
  typedef struct packed {
    logic [ADDR_W-1:0]             addr;   // first byte of the line's first row, 32-byte aligned
    logic [31:0]                   pitch;  // bytes between line rows
    afl_line_shape_e               shape;
    logic [3:0]                    words;  // 32-byte words per row to fetch, 1 to 8 (clipped)
    logic [3:0]                    rows;   // rows to fetch, 1 to 8 (clipped)
    logic [3:0]                    set;
    logic [$clog2(CACHE_WAYS)-1:0] way;
  } afl_fill_req_t;

  typedef struct packed {
    logic [AXI_DW-1:0] data;
    logic [3:0] set;
    logic [$clog2(CACHE_WAYS)-1:0] way;
    logic [2:0] word;  // word index within the line, row x words per row + column
    logic half;  // upper 16 bytes of the word (128-bit bus only)
    logic line_done;  // last beat of the line
    logic err;
  } afl_fill_data_t;

endpackage
