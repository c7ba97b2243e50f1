// Footprint record shared by the geometry engine and the resampler
package afl_src_pkg;
  import afl_pkg::*;

  // Source positions are S17.16, wide enough for any U14 offset times a step of 4.0
  localparam int unsigned POS_W = 34;
  localparam int unsigned POS_FRAC_W = 16;
  localparam int unsigned POS_INT_W = POS_W - POS_FRAC_W;
  localparam int unsigned PHASE_W = 5;
  localparam int unsigned FP_COL_W = $clog2(FP_COLS);
  localparam int unsigned FP_ROW_W = $clog2(FP_ROWS);
  localparam int unsigned QUAD_X_W = COORD_W - PPC_W;
  localparam int unsigned COEF_ROWS = 64;
  localparam int unsigned COEF_TAPS = 10;
  localparam int unsigned COEF_W = 10;

  typedef logic signed [POS_W-1:0] afl_pos_t;

  // Destination part, tile box and quad held as offsets from the tile origin
  typedef struct packed {
    afl_coord_t             tile_x;
    afl_coord_t             tile_y;
    logic [TILE_X_BITS-1:0] box_x0;
    logic [TILE_X_BITS:0]   box_x1;
    logic [TILE_Y_BITS-1:0] box_y0;
    logic [TILE_Y_BITS:0]   box_y1;
    logic [QUAD_X_W-1:0]    quad_x;      // x >> PPC_W, absolute
    logic [PPC_W-1:0]       x_low;       // x mod PPC, zero for a row quad
    logic [TILE_Y_BITS-1:0] quad_y;      // y - tile_y
    logic                   column;      // column quad: lane l is pixel (x, y + l)
    logic [PPC-1:0]         lanes;
    logic [PPC-1:0]         fill;
    logic [SLOT_W-1:0]      slot;
    logic                   pass_end;
    logic                   tile_first;
    logic                   tile_last;
    logic                   job_last;
    logic                   background;
  } afl_src_dest_t;

  // Resampler plan for one footprint request. A quad comes as one request, or
  // as several consecutive ones when its lanes' tap blocks (4x4 in warp mode,
  // the filter lengths in scale mode) do not fit one footprint. Each request
  // filters the lanes in part_lanes from its own footprint, and part_last marks
  // the quad's last request, after which the quad leaves the resampler. Every
  // request of a quad carries the same destination record, except that
  // pass_end is set only on the last one. Phases, rows and columns of lanes
  // outside part_lanes are zero. Only 1-, 2- and 5-tap scale filters, the
  // 4x4 warp block and the 5x5 convolution come this way, so every lane's
  // block fits one footprint.
  typedef struct packed {
    logic                         warp;        // 4x4 taps per lane, LDC filter
    logic [PPC-1:0]               part_lanes;
    logic                         part_last;
    logic [PPC-1:0][PHASE_W-1:0]  phase_y;
    logic [PPC-1:0][PHASE_W-1:0]  phase_x;
    logic [PPC-1:0][FP_ROW_W-1:0] row;         // first tap row in the footprint
    logic [PPC-1:0][FP_COL_W-1:0] col;         // first tap column in the footprint
    logic                         transpose;   // lanes run along the source Y axis
  } afl_src_plan_t;

  // -------------------------------------------------------------------------
  // Strip path. A scale pass with a polyphase filter runs on the strip path:
  // the geometry engine walks the pass's source window in bands of source
  // rows and sends each band as footprint requests of eight columns
  // (segments) whose records carry the horizontal stage's plan, and sends
  // the pass's destination quads to the vertical stage on a stream of their
  // own (afl_strip_item_t). Warp, convolution and background passes stay on
  // the footprint path; a marker item keeps their place in pass order on
  // the quad stream.
  // -------------------------------------------------------------------------
  localparam int unsigned STRIP_ROWS = 12;
  localparam int unsigned STRIP_QUADS = TILE_W / PPC + 1;
  localparam int unsigned STRIP_QUAD_W = $clog2(STRIP_QUADS);
  localparam int unsigned STRIP_PAIRS = (STRIP_QUADS + 1) / 2;
  localparam int unsigned STRIP_PAIR_W = $clog2(STRIP_PAIRS);
  localparam int unsigned STRIP_BAND_ROWS = FP_ROWS;
  localparam int unsigned STRIP_BAND_W = $clog2(STRIP_BAND_ROWS + 1);
  localparam int unsigned STRIP_ROW_W = 9;
  localparam int unsigned STRIP_TAP_W = $clog2(COEF_TAPS);
  localparam int unsigned STRIP_WINDOW_COLS = 4 * FP_COLS;
  localparam int unsigned STRIP_WINDOW_W = $clog2(STRIP_WINDOW_COLS);
  localparam int unsigned STRIP_LANES = 2 * PPC;

  typedef logic [STRIP_ROW_W-1:0] strip_row_t;
  typedef logic signed [STRIP_ROW_W:0] strip_first_t;

  // Segment record: one step of the horizontal stage's plan. With take the
  // request's footprint is the band's next segment (eight source columns by
  // band_rows rows) and is shifted into every band row's window; without it
  // the request is nofetch and carries a plan only. With write the stage
  // filters pair (two quads of the ring row, quad_en) in every band row,
  // lane l from window column offset[l] at phase[l]. band_last marks the
  // band's last record; its last write makes the band's rows readable.
  // cols is the number of the segment's columns inside the pass's source
  // window (1 to 8). Only the checkers read it.
  typedef struct packed {
    logic                                    take;
    logic                                    write;
    logic [STRIP_BAND_W-1:0]                 band_rows;
    logic                                    band_last;
    logic [STRIP_PAIR_W-1:0]                 pair;
    logic [1:0]                              quad_en;
    logic [STRIP_LANES-1:0][STRIP_WINDOW_W-1:0] offset;
    logic [STRIP_LANES-1:0][PHASE_W-1:0]     phase;
    logic [FP_COL_W:0]                       cols;
    logic                                    one;   // 1-tap filter or bypass
    logic                                    fp16;  // FP16 source
  } afl_strip_seg_t;

  // One destination quad for the vertical stage, in pass order, or a marker
  // (foot) that stands for a whole pass of the footprint path. Rows are
  // counted from the pass's first walked row. Tap k reads row first + k
  // (first - k with descend), clamped to [0, rows - 1]; rows below hand_back
  // are not read again by the pass, and pass_last hands back all of them.
  // With transpose the items are column quads (dest.column) and quad names
  // a quad of destination rows in the ring row.
  typedef struct packed {
    logic                    foot;       // marker: the next pass runs on the footprint path
    logic                    nofetch;    // no taps: the quad leaves with zero pixels
    logic                    pass_last;
    strip_row_t              rows;
    strip_row_t              hand_back;
    strip_first_t            first;
    logic [STRIP_TAP_W-1:0]  span;       // taps minus one
    logic                    descend;
    logic                    one;
    logic [PHASE_W-1:0]      phase;
    logic [SLOT_W-1:0]       slot;
    logic [STRIP_QUAD_W-1:0] quad;
    logic                    fp16;
    logic                    clamp_unit;
    afl_src_dest_t           dest;
  } afl_strip_item_t;

  localparam int unsigned REC_PAD_W = FP_REC_W - $bits(afl_src_plan_t) - $bits(afl_src_dest_t);

  // Every record starts with the strip bit: 0 for the footprint path's
  // afl_src_rec_t, 1 for a segment record afl_strip_rec_t
  typedef struct packed {
    logic                 strip;
    logic [REC_PAD_W-2:0] pad;
    afl_src_plan_t        plan;
    afl_src_dest_t        dest;
  } afl_src_rec_t;

  localparam int unsigned STRIP_REC_PAD_W = FP_REC_W - 1 - $bits(afl_strip_seg_t);

  typedef struct packed {
    logic                       strip;
    logic [STRIP_REC_PAD_W-1:0] pad;
    afl_strip_seg_t             seg;
  } afl_strip_rec_t;

  // Quad record to its compact form
  function automatic afl_src_dest_t dest_pack(input afl_quad_t quad);
    afl_src_dest_t dest;
    dest.tile_x = quad.tile_x;
    dest.tile_y = quad.tile_y;
    dest.box_x0 = TILE_X_BITS'(quad.tile_box.x0 - quad.tile_x);
    dest.box_x1 = (TILE_X_BITS + 1)'(quad.tile_box.x1 - quad.tile_x);
    dest.box_y0 = TILE_Y_BITS'(quad.tile_box.y0 - quad.tile_y);
    dest.box_y1 = (TILE_Y_BITS + 1)'(quad.tile_box.y1 - quad.tile_y);
    dest.quad_x = quad.x[COORD_W-1:PPC_W];
    dest.x_low = quad.x[PPC_W-1:0];
    dest.column = quad.column;
    dest.quad_y = TILE_Y_BITS'(quad.y - quad.tile_y);
    dest.lanes = quad.lanes;
    dest.fill = quad.fill;
    dest.slot = quad.slot;
    dest.pass_end = quad.pass_end;
    dest.tile_first = quad.tile_first;
    dest.tile_last = quad.tile_last;
    dest.job_last = quad.job_last;
    dest.background = quad.background;
    return dest;
  endfunction

  // Compact form back to the quad record
  function automatic afl_quad_t dest_unpack(input afl_src_dest_t dest);
    afl_quad_t quad;
    quad.x = {dest.quad_x, dest.x_low};
    quad.column = dest.column;
    quad.y = dest.tile_y + COORD_W'(dest.quad_y);
    quad.lanes = dest.lanes;
    quad.fill = dest.fill;
    quad.slot = dest.slot;
    quad.pass_end = dest.pass_end;
    quad.tile_first = dest.tile_first;
    quad.tile_last = dest.tile_last;
    quad.job_last = dest.job_last;
    quad.background = dest.background;
    quad.tile_x = dest.tile_x;
    quad.tile_y = dest.tile_y;
    quad.tile_box.x0 = dest.tile_x + COORD_W'(dest.box_x0);
    quad.tile_box.x1 = dest.tile_x + COORD_W'(dest.box_x1);
    quad.tile_box.y0 = dest.tile_y + COORD_W'(dest.box_y0);
    quad.tile_box.y1 = dest.tile_y + COORD_W'(dest.box_y1);
    return quad;
  endfunction

endpackage
