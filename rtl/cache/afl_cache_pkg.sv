// Surface cache types and line placement
package afl_cache_pkg;
  import afl_pkg::*;

  localparam int unsigned WAY_W = $clog2(CACHE_WAYS);
  localparam int unsigned SET_W = $clog2(CACHE_SETS);
  localparam int unsigned BANK_W = $clog2(CACHE_BANKS);
  localparam int unsigned BANK_ADDR_W = $clog2(CACHE_BANK_DEPTH);
  localparam int unsigned LINE_WORD_W = 3;
  localparam int unsigned SHAPES = 4;

  // An 8x5 window of up to 8 bytes per pixel spans at most 3 words per row
  // and, for 256Bx1 lines, 2 x 5 lines.
  localparam int unsigned FP_WORD_COLS = 3;
  localparam int unsigned FP_WORDS = FP_WORD_COLS * FP_ROWS;
  localparam int unsigned FP_LINES = 10;
  localparam int unsigned LINE_SLOT_W = $clog2(FP_LINES);
  localparam int unsigned ROW_BYTES = FP_WORD_COLS * WORD_BYTES;
  localparam int unsigned COL_OFFSET_W = $clog2(ROW_BYTES);

  // Line coordinates of a plane of up to 65,536 pixels of 8 bytes
  localparam int unsigned LINE_COL_W = 14;
  localparam int unsigned LINE_ROW_W = 16;
  localparam int unsigned WORD_COL_W = 14;

  // Reference counts cover the latency FIFO plus the tag and bank-map stages
  localparam int unsigned REF_W = 9;

  localparam int unsigned LATENCY_DEPTH = 384;

  typedef logic [1:0] bpp_log_t;

  typedef struct packed {
    logic [SURF_ID_W-1:0]  surface;
    logic [LINE_COL_W-1:0] col;
    logic [LINE_ROW_W-1:0] row;
  } line_tag_t;

  typedef struct packed {
    logic             valid;
    logic [SET_W-1:0] set;
    line_tag_t        tag;
  } line_lookup_t;

  // Where one window word sits: its line slot and word index in the line
  typedef struct packed {
    logic                   valid;
    logic [LINE_SLOT_W-1:0] line;
    logic [LINE_WORD_W-1:0] index;
  } word_ref_t;

  typedef struct packed {
    logic             valid;
    logic [SET_W-1:0] set;
    logic [WAY_W-1:0] way;
  } line_slot_t;

  typedef struct packed {
    logic                   valid;
    logic [BANK_ADDR_W-1:0] addr;
  } bank_read_t;

  // Byte steering from the window words to the 8x5 output
  typedef struct packed {
    logic [BANK_W-1:0] bank0;  // bank of the window's first word
    bpp_log_t bpp;
    logic [FP_COLS-1:0][COL_OFFSET_W-1:0] col_offset;  // byte of each output column in a window row
    logic [FP_ROWS-1:0][2:0] row;  // window row of each output row
  } steer_t;

  typedef struct packed {
    afl_cups_side_t      cups;
    logic                nofetch;
    logic [SLOT_W-1:0]   slot;
    logic [PLANE_W-1:0]  plane;
    logic [FP_REC_W-1:0] rec;
  } fp_meta_t;

  // Address stage to tag stage
  typedef struct packed {
    line_lookup_t [FP_LINES-1:0] line;
    afl_line_shape_e             shape;
    word_ref_t [FP_WORDS-1:0]    word;
    steer_t                      steer;
    fp_meta_t                    meta;
  } lookup_t;

  // Tag stage to bank map
  typedef struct packed {
    line_slot_t [FP_LINES-1:0] line;
    logic [FP_LINES-1:0]       swap;   // line uses word index XOR 1
    word_ref_t [FP_WORDS-1:0]  word;
    steer_t                    steer;
    fp_meta_t                  meta;
  } resolved_t;

  // Latency FIFO entry
  typedef struct packed {
    line_slot_t [FP_LINES-1:0]    line;
    bank_read_t [CACHE_BANKS-1:0] bank;
    steer_t                       steer;
    fp_meta_t                     meta;
  } latency_entry_t;

  // Line allocated by the tag stage, to the fill request pipeline
  typedef struct packed {
    logic [SLOT_W-1:0]     slot;
    logic [PLANE_W-1:0]    plane;
    logic [LINE_COL_W-1:0] col;
    logic [LINE_ROW_W-1:0] row;
    logic [SET_W-1:0]      set;
    logic [WAY_W-1:0]      way;
  } fill_alloc_t;

  // Fill buffer word
  typedef struct packed {
    logic [WORD_W-1:0]      data;
    logic [BANK_W-1:0]      bank;
    logic [BANK_ADDR_W-1:0] addr;
    logic [SET_W-1:0]       set;
    logic [WAY_W-1:0]       way;
    logic                   line_done;
  } fill_word_t;

  // Formats
  function automatic logic is_rgb(input afl_format_e format);
    case (format)
      FMT_A8B8G8R8, FMT_A8R8G8B8, FMT_B8G8R8A8, FMT_R8G8B8A8, FMT_A2R10G10B10, FMT_FP16_RGBA:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic is_planar(input afl_format_e format);
    case (format)
      FMT_Y8_U8_V8_444, FMT_Y8_U8_V8_422, FMT_Y8_U8_V8_420, FMT_Y10_U10_V10_444,
          FMT_Y10_U10_V10_422, FMT_Y10_U10_V10_420, FMT_Y12_U12_V12_444, FMT_Y12_U12_V12_422,
          FMT_Y12_U12_V12_420, FMT_Y16_U16_V16_420, FMT_Y16_U16_V16_444, FMT_Y16_U16_V16_422:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic is_yuv8(input afl_format_e format);
    case (format)
      FMT_Y8_UV8_444, FMT_Y8_UV8_422, FMT_Y8_UV8_420, FMT_Y8_U8_V8_444, FMT_Y8_U8_V8_422,
          FMT_Y8_U8_V8_420:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [1:0] plane_count(input afl_format_e format);
    if (is_rgb(format)) return 2'd1;
    if (is_planar(format)) return 2'd3;
    return 2'd2;
  endfunction

  // log2 of the bytes per sample (or chroma pair) of one plane
  function automatic bpp_log_t sample_bytes_log2(input afl_format_e format,
                                                 input logic [PLANE_W-1:0] plane);
    logic chroma_pair;
    chroma_pair = plane != '0 && !is_planar(format);
    if (format == FMT_FP16_RGBA) return 2'd3;
    if (is_rgb(format)) return 2'd2;
    if (is_yuv8(format)) return chroma_pair ? 2'd1 : 2'd0;
    return chroma_pair ? 2'd2 : 2'd1;
  endfunction

  // log2 of the bytes per footprint column. Chroma windows take four samples
  // (two 4-byte pairs) per column, so one read covers 32 or 16 chroma samples.
  function automatic bpp_log_t bytes_per_pixel_log2(input afl_format_e format,
                                                    input logic [PLANE_W-1:0] plane);
    bpp_log_t sample;
    sample = sample_bytes_log2(format, plane);
    if (plane == '0) return sample;
    return sample == 2'd0 ? 2'd2 : 2'd3;
  endfunction

  // Some helpers read only part of the shape code
  /* verilator lint_off UNUSEDSIGNAL */
  // Line shapes: 2^shape words by 2^(3 - shape) rows
  function automatic logic [1:0] words_log2(input afl_line_shape_e shape);
    return shape[1:0];
  endfunction

  function automatic logic [1:0] rows_log2(input afl_line_shape_e shape);
    return 2'd3 - shape[1:0];
  endfunction

  // 64Bx4 and 128Bx2 lines start on even banks only
  function automatic logic shape_even(input afl_line_shape_e shape);
    return shape == LINE_64X4 || shape == LINE_128X2;
  endfunction

  function automatic logic [SET_W-1:0] line_set(input afl_line_shape_e shape,
                                                input logic [LINE_COL_W-1:0] col,
                                                input logic [LINE_ROW_W-1:0] row);
    logic [SET_W-1:0] c;
    logic [SET_W-1:0] r;
    c = col[SET_W-1:0];
    r = row[SET_W-1:0];
    case (shape)
      LINE_32X8: return c + {r[0], 3'b000};
      LINE_64X4: return c + {r[1:0], 2'b00} + {r[2:0], 1'b0};
      LINE_128X2: return {c[2:0], 1'b0} + r + {r[2:0], 1'b0};
      default: return {c[0], 3'b000} + r + {r[2:0], 1'b0};
    endcase
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [BANK_W-1:0] first_bank(input afl_line_shape_e shape,
                                                   input logic [SET_W-1:0] set);
    return shape_even(shape) ? {set[2:0], 1'b0} : set;
  endfunction

  // Bank and bank-address word of word `index` of a line
  function automatic logic [BANK_W-1:0] word_bank(input afl_line_shape_e shape,
                                                  input logic [SET_W-1:0] set,
                                                  input logic [LINE_WORD_W-1:0] index);
    logic [LINE_WORD_W-1:0] column;
    logic [LINE_WORD_W-1:0] row;
    column = index & LINE_WORD_W'((1 << words_log2(shape)) - 1);
    row = index >> words_log2(shape);
    return first_bank(shape, set) + BANK_W'(column) + BANK_W'(row) + BANK_W'(row) + BANK_W'(row);
  endfunction

  function automatic logic [LINE_WORD_W-1:0] word_slot(input afl_line_shape_e shape,
                                                       input logic [SET_W-1:0] set,
                                                       input logic [LINE_WORD_W-1:0] index);
    return index ^ LINE_WORD_W'(shape_even(shape) && set[SET_W-1]);
  endfunction

  // Line slot of line column offset dc and line row offset dr in a window;
  // dc = 2 only occurs for 32Bx8, whose windows span two line rows at most.
  function automatic logic [LINE_SLOT_W-1:0] line_slot_index(input logic [1:0] dc,
                                                             input logic [2:0] dr);
    if (dc == 2'd2) return LINE_SLOT_W'(4 + dr);
    return LINE_SLOT_W'({dr, dc[0]});
  endfunction

endpackage
