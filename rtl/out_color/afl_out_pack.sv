// Packer. The first stage lays out the bytes and byte enables of every
// element of each plane: a pixel of a packed format, a luma sample, or a
// chroma sample or pair. The second places each plane's elements in output
// words. Elements along an output row form a run of up to 32 bytes that
// touches at most two words, and rotating the run by its offset in the first
// word gives the data of both words, which then differ only in their
// strobes. Pixels of a packed format down a column become one word each.
module afl_out_pack
  import afl_pkg::*;
  import afl_out_pkg::*;
(
    input  logic                                                      clk,
    input  logic                                                      en,
    // Job settings
    input  afl_format_e                                               format,
    // The packer never looks at vertical subsampling.
    /* verilator lint_off UNUSEDSIGNAL */
    input  afl_out_fmt_t                                              fmt,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                      keep_alpha,
    input  logic                                                      wr_disable,
    // Formatter results and lanes
    input  logic            [   PPC-1:0][            3:0][CODE_W-1:0] code,
    input  logic            [   PPC-1:0][            3:0][FP16_W-1:0] fp16,
    input  logic            [   PPC-1:0]                              lanes,
    input  logic                                                      tile_end,
    input  afl_out_chroma_t [   PPC-1:0]                              chroma,
    input  logic            [   PPC-1:0]                              chroma_valid,
    // Lane and plane addresses, one stage later
    input  logic            [   PPC-1:0][     ADDR_W-1:0]             addr,
    input  logic            [PLANES-1:1][     ADDR_W-1:0]             chroma_addr,
    input  logic            [PLANES-1:0][WORD_ADDR_W-1:0]             next_word,
    input  logic                                                      run,
    input  logic                                                      reverse,
    output afl_out_item_t   [PLANES-1:0]                              item
);

  localparam int unsigned R = 0;
  localparam int unsigned G = 1;
  localparam int unsigned B = 2;
  localparam int unsigned A = 3;
  localparam int unsigned RunBytes = WORD_BYTES;

  typedef logic [RunBytes-1:0][7:0] run_bytes_t;

  // 16-bit sample of a code, or the code in the low byte at 8 bits
  function automatic logic [15:0] sample_bits(input logic [CODE_W-1:0] value,
                                              input afl_out_depth_e depth, input logic msb_aligned);
    case (depth)
      DEPTH_10: return msb_aligned ? {value[9:0], 6'd0} : {6'd0, value[9:0]};
      DEPTH_12: return msb_aligned ? {value[11:0], 4'd0} : {4'd0, value[11:0]};
      DEPTH_16: return value;
      default:  return {8'd0, value[7:0]};
    endcase
  endfunction

  // Stage 1: bytes of each element
  afl_out_pixel_t [PLANES-1:0][PPC-1:0] element;
  afl_out_pixel_t [PLANES-1:0][PPC-1:0] element_q;
  logic tile_end_q;
  logic sub_x_q;
  logic [1:0] luma_bytes_log2_q;
  logic [1:0] chroma_bytes_log2_q;
  logic wide;

  assign wide = is_wide_format(format);

  always_comb begin
    element = '0;
    for (int k = 0; k < PPC; k++) begin
      logic [7:0] r8;
      logic [7:0] g8;
      logic [7:0] b8;
      logic [7:0] a8;
      logic [PIXEL_BYTES_MAX-1:0] alpha_bytes;
      logic [15:0] y16;
      logic [15:0] u16;
      logic [15:0] v16;
      logic [PIXEL_BYTES_MAX-1:0] sample_strb;

      r8 = code[k][R][7:0];
      g8 = code[k][G][7:0];
      b8 = code[k][B][7:0];
      a8 = code[k][A][7:0];
      alpha_bytes = '0;
      element[0][k].strb = 8'h0F;
      case (format)
        FMT_A8R8G8B8: begin
          element[0][k].data[31:0] = {a8, r8, g8, b8};
          alpha_bytes = 8'h08;
        end
        FMT_A8B8G8R8: begin
          element[0][k].data[31:0] = {a8, b8, g8, r8};
          alpha_bytes = 8'h08;
        end
        FMT_B8G8R8A8: begin
          element[0][k].data[31:0] = {b8, g8, r8, a8};
          alpha_bytes = 8'h01;
        end
        FMT_R8G8B8A8: begin
          element[0][k].data[31:0] = {r8, g8, b8, a8};
          alpha_bytes = 8'h01;
        end
        FMT_A2R10G10B10: begin
          element[0][k].data[31:0] = {
            code[k][A][1:0], code[k][R][9:0], code[k][G][9:0], code[k][B][9:0]
          };
        end
        FMT_FP16_RGBA: begin
          element[0][k].data = {fp16[k][A], fp16[k][B], fp16[k][G], fp16[k][R]};
          element[0][k].strb = 8'hFF;
          alpha_bytes = 8'hC0;
        end
        default: ;
      endcase
      if (keep_alpha) begin
        element[0][k].strb = element[0][k].strb & ~alpha_bytes;
      end

      // YUV planes: luma, then U and V as a pair or one plane each
      if (fmt.yuv) begin
        y16 = sample_bits(code[k][G], fmt.depth, fmt.msb_aligned);
        u16 = sample_bits(chroma[k][CHROMA_U], fmt.depth, fmt.msb_aligned);
        v16 = sample_bits(chroma[k][CHROMA_V], fmt.depth, fmt.msb_aligned);
        sample_strb = fmt.depth == DEPTH_8 ? 8'h01 : 8'h03;
        element[0][k].data = {48'd0, y16};
        element[0][k].strb = sample_strb;
        if (fmt.planar) begin
          element[1][k].data = {48'd0, u16};
          element[2][k].data = {48'd0, v16};
          element[1][k].strb = chroma_valid[k] ? sample_strb : '0;
          element[2][k].strb = chroma_valid[k] ? sample_strb : '0;
        end else if (fmt.depth == DEPTH_8) begin
          element[1][k].data = {48'd0, v16[7:0], u16[7:0]};
          element[1][k].strb = chroma_valid[k] ? 8'h03 : '0;
        end else begin
          element[1][k].data = {32'd0, v16, u16};
          element[1][k].strb = chroma_valid[k] ? 8'h0F : '0;
        end
      end

      if (!lanes[k]) begin
        element[0][k].strb = '0;
      end
    end
    if (wr_disable) begin
      for (int p = 0; p < PLANES; p++) begin
        for (int k = 0; k < PPC; k++) begin
          element[p][k].strb = '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      element_q <= element;
      tile_end_q <= tile_end;
      sub_x_q <= fmt.sub_x;
      luma_bytes_log2_q <= fmt.luma_bytes_log2;
      chroma_bytes_log2_q <= fmt.chroma_bytes_log2;
    end
  end

  // Stage 2: elements in memory order
  function automatic run_bytes_t order_data(input afl_out_pixel_t [PPC-1:0] elements,
                                            input logic [1:0] size_log2, input int unsigned count,
                                            input logic backwards);
    run_bytes_t ordered;
    ordered = '0;
    for (int k = 0; k < PPC; k++) begin
      int unsigned slot;
      slot = backwards ? count - 1 - k : k;
      if (k < count) begin
        case (size_log2)
          2'd0: ordered[slot] = elements[k].data[7:0];
          2'd1: for (int b = 0; b < 2; b++) ordered[2*slot+b] = elements[k].data[8*b+:8];
          2'd2: for (int b = 0; b < 4; b++) ordered[4*slot+b] = elements[k].data[8*b+:8];
          default: for (int b = 0; b < 8; b++) ordered[8*slot+b] = elements[k].data[8*b+:8];
        endcase
      end
    end
    return ordered;
  endfunction

  function automatic logic [RunBytes-1:0] order_strb(
      input afl_out_pixel_t [PPC-1:0] elements, input logic [1:0] size_log2,
      input int unsigned count, input logic backwards);
    logic [RunBytes-1:0] ordered;
    ordered = '0;
    for (int k = 0; k < PPC; k++) begin
      int unsigned slot;
      slot = backwards ? count - 1 - k : k;
      if (k < count) begin
        case (size_log2)
          2'd0: ordered[slot] = elements[k].strb[0];
          2'd1: for (int b = 0; b < 2; b++) ordered[2*slot+b] = elements[k].strb[b];
          2'd2: for (int b = 0; b < 4; b++) ordered[4*slot+b] = elements[k].strb[b];
          default: for (int b = 0; b < 8; b++) ordered[8*slot+b] = elements[k].strb[b];
        endcase
      end
    end
    return ordered;
  endfunction

  logic [PLANES-1:0][1:0] size_log2;
  int unsigned chroma_count;
  logic [PLANES-1:0][ADDR_W-1:0] run_addr;
  run_bytes_t [PLANES-1:0] ordered;
  logic [PLANES-1:0][RunBytes-1:0] ordered_strb;

  assign chroma_count = sub_x_q ? PPC / 2 : PPC;

  always_comb begin
    size_log2[0] = luma_bytes_log2_q;
    run_addr[0] = addr[0];
    ordered[0] = order_data(element_q[0], size_log2[0], PPC, run && reverse);
    ordered_strb[0] = order_strb(element_q[0], size_log2[0], PPC, run && reverse);
    for (int p = 1; p < PLANES; p++) begin
      size_log2[p] = chroma_bytes_log2_q;
      run_addr[p] = chroma_addr[p];
      ordered[p] = order_data(element_q[p], size_log2[p], chroma_count, reverse);
      ordered_strb[p] = order_strb(element_q[p], size_log2[p], chroma_count, reverse);
    end
  end

  // Runs rotated into place, in write order
  afl_out_item_t [PLANES-1:0] next;

  always_comb begin
    next = '0;
    for (int p = 0; p < PLANES; p++) begin
      logic [WORD_OFFSET_W-1:0] offset;
      logic [WORD_W-1:0] rotated;
      logic [2*WORD_BYTES-1:0] run_strb;
      logic [WORD_ADDR_W-1:0] first_word;

      offset = run_addr[p][WORD_OFFSET_W-1:0];
      rotated = (WORD_W'(ordered[p]) << (8 * offset)) |
          (WORD_W'(ordered[p]) >> (WORD_W - 8 * offset));
      run_strb = (2 * WORD_BYTES)'(ordered_strb[p]) << offset;
      first_word = run_addr[p][ADDR_W-1:WORD_OFFSET_W];

      next[p].tile_end = tile_end_q;
      next[p].run = run || p > 0;
      next[p].wide = p == 0 && wide;
      if (run || p > 0) begin
        next[p].data = rotated;
        next[p].addr[0] = reverse ? next_word[p] : first_word;
        next[p].addr[1] = reverse ? first_word : next_word[p];
        next[p].strb[0] = reverse ? run_strb[WORD_BYTES+:WORD_BYTES] : run_strb[0+:WORD_BYTES];
        next[p].strb[1] = reverse ? run_strb[0+:WORD_BYTES] : run_strb[WORD_BYTES+:WORD_BYTES];
      end else begin
        // Packed pixels down a column, one word each
        next[p].data = ordered[p];
        for (int k = 0; k < PIECES; k++) begin
          next[p].addr[k] = addr[k][ADDR_W-1:WORD_OFFSET_W];
          next[p].strb[k] = (WORD_BYTES)'((wide ? {24'd0, element_q[0][k].strb} :
                                                  {28'd0, element_q[0][k].strb[3:0]})
                                          << addr[k][WORD_OFFSET_W-1:0]);
        end
      end
      for (int k = 0; k < PIECES; k++) begin
        next[p].valid[k] = next[p].strb[k] != '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      item <= next;
    end
  end

endmodule
