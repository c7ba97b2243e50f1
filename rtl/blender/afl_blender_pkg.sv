// Blender sizes and pipeline timing
package afl_blender_pkg;
  import afl_pkg::*;

  localparam int unsigned ACC_WORDS = TILE_W * TILE_H / PPC;
  localparam int unsigned ACC_ADDR_W = $clog2(ACC_WORDS);
  localparam int unsigned ACC_BUFFERS = 2;

  // Cycles from the accumulator read to the lane inputs, through the lane,
  // and so from the read issue to the write
  localparam int unsigned READ_LATENCY = 3;
  localparam int unsigned LANE_LATENCY = afl_fp16_pkg::TO_U1P16_LATENCY
      + afl_fp16_pkg::U1P16_MUL_LATENCY + afl_fp16_pkg::DOT2_LATENCY + 2;
  localparam int unsigned WRITE_STAGE = READ_LATENCY + LANE_LATENCY;

  typedef logic [TILE_X_BITS-1:0] local_x_t;
  typedef logic [TILE_Y_BITS-1:0] local_y_t;

endpackage
