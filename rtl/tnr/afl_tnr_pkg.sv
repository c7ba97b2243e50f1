// TNR widths, window geometry and shared arithmetic
package afl_tnr_pkg;
  import afl_pkg::*;

  localparam int unsigned CODE16_W = 16;
  localparam int unsigned CHANNELS = 3;
  localparam int unsigned TNR_PIX_W = CHANNELS * CODE16_W;
  localparam int unsigned TNR_QUAD_W = 4 * TNR_PIX_W;
  localparam int unsigned ALPHA_W = 11;
  // SAD positions of a quad: its four pixels and one neighbour on each side
  localparam int unsigned SAD_POSITIONS = 6;

  // Pipeline depths
  localparam int unsigned TNR_SAD_LATENCY = 6;
  localparam int unsigned TNR_ALPHA_LATENCY = 11;
  localparam int unsigned TNR_BILATERAL_LATENCY = 11;
  localparam int unsigned TNR_BLEND_LATENCY = 5;

  // Window: 4 apron rows above the tile's 32 rows, one quad left of its 16
  localparam int unsigned APRON_ROWS = 4;
  localparam int unsigned WIN_ROWS = TILE_H + APRON_ROWS;
  localparam int unsigned PREV_ROWS = TILE_H + 3;
  localparam int unsigned OUT_ROWS_MAX = TILE_H + 2;
  localparam int unsigned CUR_BANKS = 5;
  localparam int unsigned PREV_BANKS = 3;
  localparam int unsigned SLOTS = 2;
  // The reads of a tile start three tiles ahead of its walk, one more than
  // the current-frame window allows, to cover their latency
  localparam int unsigned FETCH_SLOTS = 3;
  localparam int unsigned FETCH_SLOT_W = 2;
  typedef logic [FETCH_SLOT_W-1:0] fetch_slot_t;

  // Job settings as the unit registers them where they enter
  typedef struct packed {
    afl_tnr_cfg_t tnr;
    logic [15:0]  img_width;   // minus 1
    logic [15:0]  img_height;  // minus 1
    logic         oetf_en;
    afl_outhub_e  tnr_src;
    logic [15:0]  seed;
  } tnr_settings_t;

  // RAM shapes
  localparam int unsigned CUR_DEPTH = 256;  // {slot, row / 5, quad}
  localparam int unsigned APRON_DEPTH = FETCH_SLOTS * 16;  // slot x 16 + quad
  localparam int unsigned PREV_LINES = 12;  // rows per bank
  localparam int unsigned PREV_DEPTH = FETCH_SLOTS * PREV_LINES * 8;  // slot, row / 3, word
  localparam int unsigned ALPHA_DEPTH = FETCH_SLOTS * OUT_ROWS_MAX * 4;  // slot, row, word

  // Chroma words of the previous frame, and plane-0 words 8 to 15 of an FP16
  // frame, by row bank and word parity: U (or pairs) and V apart
  localparam int unsigned CHROMA_U_WORDS = 4;  // per parity and row
  localparam int unsigned CHROMA_V_WORDS = 2;
  localparam int unsigned CHROMA_U_DEPTH = FETCH_SLOTS * PREV_LINES * CHROMA_U_WORDS;
  localparam int unsigned CHROMA_V_DEPTH = FETCH_SLOTS * PREV_LINES * CHROMA_V_WORDS;
  localparam int unsigned CHROMA_U_ADDR_W = $clog2(CHROMA_U_DEPTH);
  localparam int unsigned CHROMA_V_ADDR_W = $clog2(CHROMA_V_DEPTH);
  typedef logic [CHROMA_U_ADDR_W-1:0] chroma_u_addr_t;
  typedef logic [CHROMA_V_ADDR_W-1:0] chroma_v_addr_t;

  // Apron reads take the first tags of their client, previous-frame chroma
  // the rest
  localparam int unsigned APRON_TAGS = 8;

  localparam int unsigned APRON_ADDR_W = $clog2(APRON_DEPTH);
  localparam int unsigned PREV_ADDR_W = $clog2(PREV_DEPTH);
  localparam int unsigned ALPHA_ADDR_W = $clog2(ALPHA_DEPTH);
  typedef logic [APRON_ADDR_W-1:0] apron_addr_t;
  typedef logic [PREV_ADDR_W-1:0] prev_addr_t;
  typedef logic [ALPHA_ADDR_W-1:0] alpha_addr_t;

  // Window RAM addresses of the fetched surfaces
  function automatic apron_addr_t apron_address(input fetch_slot_t slot, input logic [3:0] quad);
    return apron_addr_t'(slot * 16) + apron_addr_t'(quad);
  endfunction

  function automatic prev_addr_t prev_address(input fetch_slot_t slot, input logic [3:0] line,
                                              input logic [2:0] word);
    return prev_addr_t'(slot * PREV_LINES * 8) + prev_addr_t'({line, word});
  endfunction

  function automatic alpha_addr_t alpha_address(input fetch_slot_t slot, input logic [5:0] row,
                                                input logic [1:0] word);
    return alpha_addr_t'(slot * OUT_ROWS_MAX * 4) + alpha_addr_t'({row, word});
  endfunction

  function automatic chroma_u_addr_t chroma_u_address(
      input fetch_slot_t slot, input logic [3:0] line, input logic [1:0] index);
    return chroma_u_addr_t'(slot * PREV_LINES * CHROMA_U_WORDS) +
        chroma_u_addr_t'(line * CHROMA_U_WORDS) + chroma_u_addr_t'(index);
  endfunction

  function automatic chroma_v_addr_t chroma_v_address(input fetch_slot_t slot,
                                                      input logic [3:0] line, input logic index);
    return chroma_v_addr_t'(slot * PREV_LINES * CHROMA_V_WORDS) +
        chroma_v_addr_t'(line * CHROMA_V_WORDS) + chroma_v_addr_t'(index);
  endfunction

  // Chroma rows of a 4:2:0 frame for luma row y at siting s: floor((2 y - s) / 4)
  function automatic logic signed [COORD_W+1:0] chroma_row(input logic signed [COORD_W+1:0] y,
                                                           input logic [1:0] siting);
    logic signed [COORD_W+1:0] q;
    q = (y <<< 1) - signed'((COORD_W + 2)'(siting));
    return q >>> 2;
  endfunction

  typedef logic [CODE16_W-1:0] code16_t;
  typedef code16_t [CHANNELS-1:0] tnr_pix_t;
  typedef tnr_pix_t [3:0] tnr_quad_t;
  typedef logic [ALPHA_W-1:0] alpha_t;

  // One tile as the fetch, walker and writer see it
  typedef struct packed {
    afl_coord_t tx;
    afl_coord_t ty;
    logic       last_col;  // tile at the right edge
    logic       last_row;  // tile at the bottom edge
  } tnr_tile_t;

  // Neighbourhood of one output quad: 5 rows x 8 columns of the current
  // frame and 3 x 8 of the previous, both starting two columns left of lane 0
  typedef struct packed {
    tnr_pix_t [4:0][7:0]     cur;
    tnr_pix_t [2:0][7:0]     prev;
    alpha_t [3:0]            prev_alpha;
    logic signed [COORD_W:0] x;           // lane 0
    afl_coord_t              y;
    logic [3:0]              lanes;
    logic                    row_end;
  } tnr_hood_t;

  // Result of one output quad, ahead of packing
  typedef struct packed {
    tnr_pix_t [3:0]          code;     // n-bit codes, or FP16 values
    logic [3:0][15:0]        alpha;
    logic signed [COORD_W:0] x;
    afl_coord_t              y;
    logic [3:0]              lanes;
    logic                    row_end;
  } tnr_result_t;

  // Rounding of t / 2^k
  typedef enum logic [1:0] {
    TNR_RND_TRUNC = 2'd0,
    TNR_RND_AFZ   = 2'd1,
    TNR_RND_RNE   = 2'd2
  } tnr_round_e;

  // Signed t / 2^k rounded, t of up to 40 bits
  function automatic logic signed [39:0] round_shift(input logic signed [39:0] t,
                                                     input int unsigned k, input tnr_round_e mode);
    logic [39:0] magnitude;
    logic [39:0] quotient;
    logic [39:0] rest;
    logic [39:0] half;
    logic up;
    magnitude = t < 0 ? 40'(-t) : 40'(t);
    quotient = magnitude >> k;
    rest = magnitude & ((40'd1 << k) - 40'd1);
    half = 40'd1 << (k - 1);
    case (mode)
      TNR_RND_AFZ: up = rest >= half;
      TNR_RND_RNE: up = rest > half || (rest == half && quotient[0]);
      default: up = 1'b0;
    endcase
    quotient = quotient + 40'(up);
    return t < 0 ? -signed'(quotient) : signed'(quotient);
  endfunction

  // FP16 to a 16-bit code, RNE(clamp(v, 0, 1) x 65535), NaN 0
  function automatic code16_t fp16_to_code16(input logic [15:0] value);
    logic [4:0] exponent;
    logic [24:0] scaled;
    logic [40:0] product;
    logic [23:0] rest;
    logic [16:0] code;
    logic up;
    exponent = value[14:10];
    if (value[15] || exponent == 5'h1F) begin
      // negative, infinity or NaN; +Inf is caught below
      return (!value[15] && exponent == 5'h1F && value[9:0] == '0) ? 16'hFFFF : 16'h0000;
    end
    if (exponent >= 5'd15) begin
      return 16'hFFFF;
    end
    if (exponent == '0) begin
      scaled = {15'd0, value[9:0]};
    end else begin
      scaled = 25'({1'b1, value[9:0]}) << (exponent - 5'd1);
    end
    product = (41'(scaled) << 16) - 41'(scaled);
    rest = product[23:0];
    code = product[40:24];
    up = rest > 24'h800000 || (rest == 24'h800000 && code[0]);
    return 16'(code + 17'(up));
  endfunction

  // Domain coefficient index by distance, i^2 + j^2 of 0, 1, 2, 4, 5, 8
  function automatic int unsigned domain_index(input int i, input int j);
    int d;
    d = i * i + j * j;
    case (d)
      0: return 0;
      1: return 1;
      2: return 2;
      4: return 3;
      5: return 4;
      default: return 5;
    endcase
  endfunction

  // Pixel formats of the TNR frame: every output format
  function automatic logic tnr_format_ok(input afl_format_e format);
    return afl_out_pkg::out_format(format).yuv || format inside {
        FMT_A8B8G8R8, FMT_A8R8G8B8, FMT_B8G8R8A8, FMT_R8G8B8A8, FMT_A2R10G10B10, FMT_FP16_RGBA};
  endfunction

endpackage
