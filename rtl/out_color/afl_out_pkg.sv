// Output color path: stage latencies and the formatter's item types
package afl_out_pkg;
  import afl_pkg::*;

  // Stage latencies, fixed whether a stage is enabled or bypassed
  localparam int unsigned OCSC0_LATENCY = 9;
  localparam int unsigned OETF_LATENCY = 15;
  localparam int unsigned OCSC1_LATENCY = 5;
  localparam int unsigned HUB_LATENCY = 1;
  localparam int unsigned QUANT_LATENCY = 3;
  localparam int unsigned DITHER_LATENCY = 4;
  localparam int unsigned DITHER_COORD_W = 14;
  localparam int unsigned PACK_LATENCY = 2;
  localparam int unsigned COLOR_LATENCY = OCSC0_LATENCY + OETF_LATENCY + OCSC1_LATENCY;
  localparam int unsigned PIPE_LATENCY = COLOR_LATENCY + HUB_LATENCY + QUANT_LATENCY + PACK_LATENCY;

  localparam int unsigned WORD_OFFSET_W = $clog2(WORD_BYTES);
  localparam int unsigned WORD_ADDR_W = ADDR_W - WORD_OFFSET_W;
  localparam int unsigned PIECES = PPC;
  localparam int unsigned PIXEL_BYTES_MAX = 8;
  localparam int unsigned CODE_W = 16;
  localparam int unsigned ALPHA = 3;

  typedef logic [PPC-1:0][2:0][COMP_W-1:0] afl_out_rgb_t;

  // Fixed-point depths of the formatter
  typedef enum logic [2:0] {
    DEPTH_8  = 3'd0,
    DEPTH_10 = 3'd1,
    DEPTH_2  = 3'd2,
    DEPTH_12 = 3'd3,
    DEPTH_16 = 3'd4
  } afl_out_depth_e;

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
