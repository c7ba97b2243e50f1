// Line fill requests.
// An allocated line becomes a fill request with the address of its first
// row and the words and rows that lie inside the padded plane. The address
// is base + row x pitch + byte column, with the 16x32 product split into two
// 16x16 halves so that each stage holds one multiply or one wide add. The
// three-term address sum is split at bit 20: stage 3 adds the low halves and
// stage 4 the high halves with the low carry.
module afl_cache_fill_req
  import afl_pkg::*;
  import afl_cache_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
           afl_cfg_if.unit cfg,
    input  logic           alloc_valid,
    output logic           alloc_ready,
    input  fill_alloc_t    alloc,
    output logic           req_valid,
    input  logic           req_ready,
    output afl_fill_req_t  req
);

  localparam int unsigned AllocDepth = 4;
  localparam int unsigned RowW = LINE_ROW_W;
  localparam int unsigned WordW = WORD_COL_W + 3;

  logic head_valid;
  logic head_ready;
  // The FIFO count and most slot fields are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(AllocDepth+1)-1:0] alloc_count;
  afl_slot_cfg_t slot_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  fill_alloc_t head;

  logic valid_1;
  logic valid_2;
  logic valid_3;
  logic valid_4;
  logic ready_1;
  logic ready_2;
  logic ready_3;
  logic ready_4;
  logic skid_ready;

  afl_fifo #(
      .WIDTH($bits(fill_alloc_t)),
      .DEPTH(AllocDepth)
  ) u_alloc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (alloc_valid),
      .in_ready (alloc_ready),
      .in_data  (alloc),
      .out_valid(head_valid),
      .out_ready(head_ready),
      .out_data (head),
      .count    (alloc_count)
  );

  // Handshakes
  assign ready_4 = !valid_4 || skid_ready;
  assign ready_3 = !valid_3 || ready_4;
  assign ready_2 = !valid_2 || ready_3;
  assign ready_1 = !valid_1 || ready_2;
  assign head_ready = ready_1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_1 <= 1'b0;
      valid_2 <= 1'b0;
      valid_3 <= 1'b0;
      valid_4 <= 1'b0;
    end else begin
      if (ready_1) valid_1 <= head_valid;
      if (ready_2) valid_2 <= valid_1;
      if (ready_3) valid_3 <= valid_2;
      if (ready_4) valid_4 <= valid_3;
    end
  end

  // Stage 1: plane geometry
  logic [ADDR_W-1:0] base_1;
  logic [31:0] pitch_1;
  logic [RowW-1:0] row_1;
  logic [WordW-1:0] word_1;
  logic [16:0] width_1;
  logic [16:0] height_1;
  bpp_log_t bpp_1;
  afl_line_shape_e shape_1;
  logic [SET_W-1:0] set_1;
  logic [WAY_W-1:0] way_1;

  assign slot_cfg = cfg.cfg.slot[head.slot];

  always_ff @(posedge clk) begin
    if (ready_1) begin
      for (int p = 0; p < PLANES; p++) begin
        if (head.plane == PLANE_W'(p)) begin
          base_1  <= slot_cfg.plane_addr[p][ADDR_W-1:0];
          pitch_1 <= slot_cfg.plane_pitch[p];
        end
      end
      row_1 <= head.row << rows_log2(slot_cfg.fmt.line_shape);
      word_1 <= WordW'(head.col) << words_log2(slot_cfg.fmt.line_shape);
      width_1 <= 17'(head.plane == '0 ? slot_cfg.luma_wpad : slot_cfg.chroma_wpad) + 1'b1;
      height_1 <= 17'(head.plane == '0 ? slot_cfg.luma_hpad : slot_cfg.chroma_hpad) + 1'b1;
      bpp_1 <= sample_bytes_log2(slot_cfg.fmt.pixel_format, head.plane);
      shape_1 <= slot_cfg.fmt.line_shape;
      set_1 <= head.set;
      way_1 <= head.way;
    end
  end

  // Stage 2: partial products, column address, words per plane row
  logic [RowW+15:0] product_low_2;
  logic [ADDR_W-17:0] product_high_2;
  logic [ADDR_W-1:0] column_addr_2;
  logic [WordW-1:0] plane_words_2;
  logic [RowW-1:0] row_2;
  logic [WordW-1:0] word_2;
  logic [16:0] height_2;
  afl_line_shape_e shape_2;
  logic [SET_W-1:0] set_2;
  logic [WAY_W-1:0] way_2;
  logic [31:0] pitch_2;
  logic [19:0] plane_bytes;

  assign plane_bytes = 20'(width_1) << bpp_1;

  always_ff @(posedge clk) begin
    if (ready_2) begin
      product_low_2 <= row_1 * pitch_1[15:0];
      product_high_2 <= row_1 * pitch_1[31:16];
      column_addr_2 <= base_1 + (ADDR_W'(word_1) << 5);
      plane_words_2 <= WordW'((plane_bytes + 20'd31) >> 5);
      row_2 <= row_1;
      word_2 <= word_1;
      height_2 <= height_1;
      shape_2 <= shape_1;
      set_2 <= set_1;
      way_2 <= way_1;
      pitch_2 <= pitch_1;
    end
  end

  // Stage 3: low address half, clip to the plane
  localparam int unsigned SplitW = 20;
  localparam int unsigned HighW = ADDR_W - SplitW;
  localparam int unsigned LowSumW = SplitW + 2;

  logic [LowSumW-1:0] addr_low_3;
  logic [HighW-1:0] column_high_3;
  logic [RowW+15-SplitW:0] product_low_high_3;
  logic [HighW-1:0] product_high_high_3;
  logic [3:0] words_3;
  logic [3:0] rows_3;
  afl_line_shape_e shape_3;
  logic [SET_W-1:0] set_3;
  logic [WAY_W-1:0] way_3;
  logic [31:0] pitch_3;
  logic [WordW-1:0] words_left;
  logic [16:0] rows_left;
  logic [3:0] line_words;
  logic [3:0] line_rows;

  assign words_left = plane_words_2 - word_2;
  assign rows_left  = height_2 - 17'(row_2);
  assign line_words = 4'd1 << words_log2(shape_2);
  assign line_rows  = 4'd1 << rows_log2(shape_2);

  always_ff @(posedge clk) begin
    if (ready_3) begin
      addr_low_3 <= LowSumW'(column_addr_2[SplitW-1:0]) + LowSumW'(product_low_2[SplitW-1:0])
          + LowSumW'({product_high_2[SplitW-17:0], 16'd0});
      column_high_3 <= column_addr_2[ADDR_W-1:SplitW];
      product_low_high_3 <= product_low_2[RowW+15:SplitW];
      product_high_high_3 <= product_high_2[ADDR_W-17:SplitW-16];
      words_3 <= words_left < WordW'(line_words) ? 4'(words_left) : line_words;
      rows_3 <= rows_left < 17'(line_rows) ? 4'(rows_left) : line_rows;
      shape_3 <= shape_2;
      set_3 <= set_2;
      way_3 <= way_2;
      pitch_3 <= pitch_2;
    end
  end

  // Stage 4: high address half
  afl_fill_req_t req_4;

  always_ff @(posedge clk) begin
    if (ready_4) begin
      req_4.addr <= {
        column_high_3 + HighW'(product_low_high_3) + product_high_high_3 + HighW'(addr_low_3[LowSumW-1:SplitW]),
        addr_low_3[SplitW-1:0]
      };
      req_4.pitch <= pitch_3;
      req_4.shape <= shape_3;
      req_4.words <= words_3;
      req_4.rows <= rows_3;
      req_4.set <= set_3;
      req_4.way <= way_3;
    end
  end

  afl_skid #(
      .WIDTH($bits(afl_fill_req_t))
  ) u_req_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_4),
      .in_ready (skid_ready),
      .in_data  (req_4),
      .out_valid(req_valid),
      .out_ready(req_ready),
      .out_data (req)
  );

endmodule
