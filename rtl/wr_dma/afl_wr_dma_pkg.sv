// Types shared by the blocks of the write DMA
package afl_wr_dma_pkg;
  import afl_pkg::*;

  localparam int unsigned BEAT_BYTES = AXI_DW / 8;
  localparam int unsigned WORD_BEATS = WORD_BYTES / BEAT_BYTES;
  localparam int unsigned WR_CLIENT_W = 2;
  localparam int unsigned FENCE_GROUPS = WR_OUTSTANDING;
  localparam int unsigned FENCE_GROUP_W = $clog2(FENCE_GROUPS);

  // Word leaving the merge stage
  typedef struct packed {
    logic [ADDR_W-1:0]     addr;
    logic [WORD_W-1:0]     data;
    logic [WORD_BYTES-1:0] strb;
    logic                  last;   // the burst ends with this word
    logic                  fence;
  } afl_wr_word_t;

  // Closed burst waiting for its AW
  typedef struct packed {
    logic [ADDR_W-1:0] addr;   // first beat
    logic [7:0]        len;    // beats minus 1
    logic              upper;  // first beat is the upper half of its word
    logic              data;   // clear for a fence with nothing to write
    logic              fence;
  } afl_wr_burst_t;

  // Burst in W order
  typedef struct packed {
    logic [WR_CLIENT_W-1:0] client;
    logic                   discard;  // dropped before its AW, data is only popped
    logic [7:0]             len;
    logic                   upper;
  } afl_wr_order_t;

endpackage
