// Output color path: stage latencies and the formatter's item types
package afl_out_pkg;
  import afl_pkg::*;

  // Stage latencies, fixed whether a stage is enabled or bypassed: the shared
  // arithmetic of afl_color_pkg and the stage's own clocks, which each colour
  // stage module checks at elaboration.
  localparam int unsigned OCSC0_LATENCY = afl_color_pkg::MAT_FLOAT_LATENCY + 2;  // widening, handling
  localparam int unsigned OETF_LATENCY = afl_color_pkg::LUT_LATENCY + 2;  // threshold, saturation
  localparam int unsigned OCSC1_LATENCY = afl_color_pkg::MAT_FIXED_LATENCY;
  localparam int unsigned HUB_LATENCY = 1;
  localparam int unsigned QUANT_LATENCY = 3;
  localparam int unsigned CHROMA_LATENCY = 2;
  localparam int unsigned DITHER_LATENCY = 4;
  localparam int unsigned DITHER_COORD_W = 14;
  localparam int unsigned PACK_LATENCY = 2;
  localparam int unsigned COLOR_LATENCY = OCSC0_LATENCY + OETF_LATENCY + OCSC1_LATENCY;
  localparam int unsigned PIPE_LATENCY = COLOR_LATENCY + HUB_LATENCY + QUANT_LATENCY +
      CHROMA_LATENCY + PACK_LATENCY;

  localparam int unsigned WORD_OFFSET_W = $clog2(WORD_BYTES);
  localparam int unsigned WORD_ADDR_W = ADDR_W - WORD_OFFSET_W;
  localparam int unsigned PIECES = PPC;
  localparam int unsigned PIXEL_BYTES_MAX = 8;
  localparam int unsigned CODE_W = 16;
  localparam int unsigned ALPHA = 3;
  localparam int unsigned CHROMA_SUM_W = CODE_W + 1;
  // Quads along one memory row of a tile, and their index bits
  localparam int unsigned ROW_QUADS = TILE_W / PPC;
  localparam int unsigned ROW_QUAD_W = $clog2(ROW_QUADS);

  typedef logic [PPC-1:0][2:0][COMP_W-1:0] afl_out_rgb_t;

  // Chroma components of a YUV output, U then V
  localparam int unsigned CHROMA_U = 0;
  localparam int unsigned CHROMA_V = 1;
  typedef logic [1:0][CODE_W-1:0] afl_out_chroma_t;

  // Fixed-point depths of the formatter
  typedef enum logic [2:0] {
    DEPTH_8  = 3'd0,
    DEPTH_10 = 3'd1,
    DEPTH_2  = 3'd2,
    DEPTH_12 = 3'd3,
    DEPTH_16 = 3'd4
  } afl_out_depth_e;

  // Output format decode. Byte sizes are log2 of the bytes of a pixel, a
  // luma sample, or a chroma sample or pair.
  typedef struct packed {
    logic           yuv;
    logic           planar;
    logic           sub_x;
    logic           sub_y;
    logic           msb_aligned;        // semi-planar 10 and 12 bits
    afl_out_depth_e depth;
    logic [1:0]     luma_bytes_log2;
    logic [1:0]     chroma_bytes_log2;
  } afl_out_fmt_t;

  function automatic afl_out_fmt_t out_format(input afl_format_e format);
    afl_out_fmt_t info;
    info = '0;
    info.depth = DEPTH_8;
    info.luma_bytes_log2 = 2'd2;
    case (format)
      FMT_FP16_RGBA: info.luma_bytes_log2 = 2'd3;
      FMT_A2R10G10B10: info.depth = DEPTH_10;
      FMT_Y8_UV8_444, FMT_Y8_UV8_422, FMT_Y8_UV8_420: begin
        info.yuv = 1'b1;
        info.luma_bytes_log2 = 2'd0;
        info.chroma_bytes_log2 = 2'd1;
      end
      FMT_Y8_U8_V8_444, FMT_Y8_U8_V8_422, FMT_Y8_U8_V8_420: begin
        info.yuv = 1'b1;
        info.planar = 1'b1;
        info.luma_bytes_log2 = 2'd0;
        info.chroma_bytes_log2 = 2'd0;
      end
      FMT_Y10_UV10_444, FMT_Y10_UV10_422, FMT_Y10_UV10_420: begin
        info.yuv = 1'b1;
        info.msb_aligned = 1'b1;
        info.depth = DEPTH_10;
      end
      FMT_Y12_UV12_444, FMT_Y12_UV12_422, FMT_Y12_UV12_420: begin
        info.yuv = 1'b1;
        info.msb_aligned = 1'b1;
        info.depth = DEPTH_12;
      end
      FMT_Y16_VU16_444, FMT_Y16_VU16_422, FMT_Y16_VU16_420: begin
        info.yuv   = 1'b1;
        info.depth = DEPTH_16;
      end
      FMT_Y10_U10_V10_444, FMT_Y10_U10_V10_422, FMT_Y10_U10_V10_420: begin
        info.yuv = 1'b1;
        info.planar = 1'b1;
        info.depth = DEPTH_10;
      end
      FMT_Y12_U12_V12_444, FMT_Y12_U12_V12_422, FMT_Y12_U12_V12_420: begin
        info.yuv = 1'b1;
        info.planar = 1'b1;
        info.depth = DEPTH_12;
      end
      FMT_Y16_U16_V16_444, FMT_Y16_U16_V16_422, FMT_Y16_U16_V16_420: begin
        info.yuv = 1'b1;
        info.planar = 1'b1;
        info.depth = DEPTH_16;
      end
      default: ;
    endcase
    if (info.yuv && info.depth != DEPTH_8) begin
      info.luma_bytes_log2   = 2'd1;
      info.chroma_bytes_log2 = info.planar ? 2'd1 : 2'd2;
    end
    case (format)
      FMT_Y8_UV8_422, FMT_Y8_U8_V8_422, FMT_Y10_UV10_422, FMT_Y10_U10_V10_422, FMT_Y12_UV12_422,
          FMT_Y12_U12_V12_422, FMT_Y16_VU16_422, FMT_Y16_U16_V16_422:
      info.sub_x = 1'b1;
      FMT_Y8_UV8_420, FMT_Y8_U8_V8_420, FMT_Y10_UV10_420, FMT_Y10_U10_V10_420, FMT_Y12_UV12_420,
          FMT_Y12_U12_V12_420, FMT_Y16_VU16_420, FMT_Y16_U16_V16_420: begin
        info.sub_x = 1'b1;
        info.sub_y = 1'b1;
      end
      default: ;
    endcase
    return info;
  endfunction

  // One formatted quad, split into word pieces in write order. Pieces of a
  // run share one rotated data word; pieces of a lane walk each hold their
  // own pixel, repeated across the word.
  typedef struct packed {
    logic [PIECES-1:0]                  valid;
    logic [PIECES-1:0][WORD_ADDR_W-1:0] addr;
    logic [PIECES-1:0][WORD_BYTES-1:0]  strb;
    logic                               run;
    logic                               wide;
    logic [WORD_W-1:0]                  data;
    logic                               tile_end;
  } afl_out_item_t;

  // Formatted bytes of one pixel
  typedef struct packed {
    logic [PIXEL_BYTES_MAX*8-1:0] data;
    logic [PIXEL_BYTES_MAX-1:0]   strb;
  } afl_out_pixel_t;

  function automatic logic is_wide_format(input afl_format_e format);
    return format == FMT_FP16_RGBA;
  endfunction

endpackage
