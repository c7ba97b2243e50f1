// Packer. The first stage lays out each pixel's bytes and byte enables for
// the output format; the second places the quad in output words. Lanes along
// an output row form a run of up to 32 bytes that touches at most two words,
// and rotating the run by its offset in the first word gives the data of
// both words, which then differ only in their strobes. Lanes down a column
// become one word each. Planar and subsampled formats slot in beside the
// packed ones here.
module afl_out_pack
  import afl_pkg::*;
  import afl_out_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            en,
    // Job settings
    input  afl_format_e                                     format,
    input  logic                                            keep_alpha,
    input  logic                                            wr_disable,
    // Formatter results and lanes
    input  logic          [PPC-1:0][       3:0][CODE_W-1:0] code,
    input  logic          [PPC-1:0][       3:0][FP16_W-1:0] fp16,
    input  logic          [PPC-1:0]                         lanes,
    input  logic                                            tile_end,
    // Lane addresses, one stage later
    input  logic          [PPC-1:0][ADDR_W-1:0]             addr,
    input  logic                                            run,
    input  logic                                            reverse,
    output afl_out_item_t                                   item
);

  localparam int unsigned R = 0;
  localparam int unsigned G = 1;
  localparam int unsigned B = 2;
  localparam int unsigned A = 3;
  localparam int unsigned RunBytes = WORD_BYTES;

  // Stage 1: bytes of each pixel
  afl_out_pixel_t [PPC-1:0] pixel;
  afl_out_pixel_t [PPC-1:0] pixel_q;
  logic tile_end_q;
  logic wide;

  assign wide = is_wide_format(format);

  always_comb begin
    for (int k = 0; k < PPC; k++) begin
      logic [7:0] r8;
      logic [7:0] g8;
      logic [7:0] b8;
      logic [7:0] a8;
      logic [PIXEL_BYTES_MAX-1:0] alpha_bytes;

      r8 = code[k][R][7:0];
      g8 = code[k][G][7:0];
      b8 = code[k][B][7:0];
      a8 = code[k][A][7:0];
      pixel[k].data = '0;
      pixel[k].strb = 8'h0F;
      alpha_bytes = '0;
      case (format)
        FMT_A8R8G8B8: begin
          pixel[k].data[31:0] = {a8, r8, g8, b8};
          alpha_bytes = 8'h08;
        end
        FMT_A8B8G8R8: begin
          pixel[k].data[31:0] = {a8, b8, g8, r8};
          alpha_bytes = 8'h08;
        end
        FMT_B8G8R8A8: begin
          pixel[k].data[31:0] = {b8, g8, r8, a8};
          alpha_bytes = 8'h01;
        end
        FMT_R8G8B8A8: begin
          pixel[k].data[31:0] = {r8, g8, b8, a8};
          alpha_bytes = 8'h01;
        end
        FMT_A2R10G10B10: begin
          pixel[k].data[31:0] = {
            code[k][A][1:0], code[k][R][9:0], code[k][G][9:0], code[k][B][9:0]
          };
        end
        FMT_FP16_RGBA: begin
          pixel[k].data = {fp16[k][A], fp16[k][B], fp16[k][G], fp16[k][R]};
          pixel[k].strb = 8'hFF;
          alpha_bytes   = 8'hC0;
        end
        default: begin
          // YUV outputs are not built and write nothing
          pixel[k].strb = '0;
        end
      endcase
      if (keep_alpha) begin
        pixel[k].strb = pixel[k].strb & ~alpha_bytes;
      end
      if (!lanes[k] || wr_disable) begin
        pixel[k].strb = '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      pixel_q <= pixel;
      tile_end_q <= tile_end;
    end
  end

  // Stage 2: run or lane order
  logic [RunBytes-1:0][7:0] ordered;
  logic [RunBytes-1:0] ordered_strb;

  always_comb begin
    ordered = '0;
    ordered_strb = '0;
    for (int k = 0; k < PPC; k++) begin
      int slot;
      slot = run && reverse ? PPC - 1 - k : k;
      if (wide) begin
        for (int b = 0; b < 8; b++) begin
          ordered[8*slot+b] = pixel_q[k].data[8*b+:8];
          ordered_strb[8*slot+b] = pixel_q[k].strb[b];
        end
      end else begin
        for (int b = 0; b < 4; b++) begin
          ordered[4*slot+b] = pixel_q[k].data[8*b+:8];
          ordered_strb[4*slot+b] = pixel_q[k].strb[b];
        end
      end
    end
  end

  // Run rotated into place
  logic [WORD_OFFSET_W-1:0] offset;
  logic [WORD_W-1:0] rotated;
  logic [2*WORD_BYTES-1:0] run_strb;
  logic [WORD_ADDR_W-1:0] first_word;

  assign offset = addr[0][WORD_OFFSET_W-1:0];
  assign rotated = (WORD_W'(ordered) << (8 * offset)) | (WORD_W'(ordered) >> (WORD_W - 8 * offset));
  assign run_strb = (2 * WORD_BYTES)'(ordered_strb) << offset;
  assign first_word = addr[0][ADDR_W-1:WORD_OFFSET_W];

  // Pieces in write order
  afl_out_item_t next;

  always_comb begin
    next = '0;
    next.run = run;
    next.wide = wide;
    next.tile_end = tile_end_q;
    if (run) begin
      next.data = rotated;
      next.addr[0] = reverse ? first_word + 1'b1 : first_word;
      next.addr[1] = reverse ? first_word : first_word + 1'b1;
      next.strb[0] = reverse ? run_strb[WORD_BYTES+:WORD_BYTES] : run_strb[0+:WORD_BYTES];
      next.strb[1] = reverse ? run_strb[0+:WORD_BYTES] : run_strb[WORD_BYTES+:WORD_BYTES];
    end else begin
      next.data = ordered;
      for (int k = 0; k < PIECES; k++) begin
        next.addr[k] = addr[k][ADDR_W-1:WORD_OFFSET_W];
        next.strb[k] = (WORD_BYTES)'((wide ? {24'd0, pixel_q[k].strb} : {28'd0, pixel_q[k].strb[3:0]})
                       << addr[k][WORD_OFFSET_W-1:0]);
      end
    end
    for (int k = 0; k < PIECES; k++) begin
      next.valid[k] = next.strb[k] != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      item <= next;
    end
  end

endmodule
