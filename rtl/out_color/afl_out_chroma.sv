// Chroma downsampler of the YUV outputs. Quads arrive along a memory row in
// lane order, so a horizontal pair is two neighbouring lanes, or the last
// lane of the quad before and lane 0. The first stage forms each pair's sum
// or picks the sited sample; for 4:2:0 the second stage combines it with the
// same chroma column of the row before, kept in a row store indexed by the
// quad's position in the row. Results come out in lane order, one per pair
// (or one per lane for 4:4:4), beside the delayed codes of the quad.
module afl_out_chroma
  import afl_pkg::*;
  import afl_out_pkg::*;
(
    input logic clk,
    input logic en,
    // Job settings
    input logic sub_x,
    input logic sub_y,
    input logic [1:0] siting_x,
    input logic [1:0] siting_y,
    input logic flip_x,
    input logic flip_y,
    input logic pair_x_phase,  // along parity of a pair's first lane
    input logic pair_y_phase,  // across parity of a pair's first row
    // Quantized quad
    input logic in_valid,
    input logic [PPC-1:0][3:0][CODE_W-1:0] in_code,
    input logic [PPC-1:0][3:0][FP16_W-1:0] in_fp16,
    input logic [PPC-1:0] in_lanes,
    input logic in_tile_end,
    input logic in_along_odd,
    input logic in_across_odd,
    input logic [ROW_QUAD_W-1:0] in_row_quad,
    // Two stages later
    output logic [PPC-1:0][3:0][CODE_W-1:0] out_code,
    output logic [PPC-1:0][3:0][FP16_W-1:0] out_fp16,
    output logic [PPC-1:0] out_lanes,
    output logic out_tile_end,
    output afl_out_chroma_t [PPC-1:0] chroma,
    output logic [PPC-1:0] chroma_valid
);

  localparam int unsigned Pairs = PPC / 2;
  localparam int unsigned B = 2;
  localparam int unsigned R = 0;
  localparam int unsigned VerticalW = CHROMA_SUM_W + 1;

  typedef logic [1:0][CHROMA_SUM_W-1:0] chroma_sum_t;

  function automatic int unsigned comp_of(input int unsigned c);
    return c == CHROMA_U ? B : R;
  endfunction

  // Stage 1: horizontal pairs
  logic second_odd;
  logic take_first_x;
  logic take_first_y;
  afl_out_chroma_t carry_q;
  chroma_sum_t [PPC-1:0] horizontal;
  logic [PPC-1:0] horizontal_valid;

  assign second_odd   = !(in_along_odd ^ pair_x_phase);
  assign take_first_x = (siting_x == 2'd0) ^ flip_x;
  assign take_first_y = (siting_y == 2'd0) ^ flip_y;

  always_comb begin
    logic [CODE_W-1:0] first;
    logic [CODE_W-1:0] second;
    first = '0;
    second = '0;
    horizontal = '0;
    horizontal_valid = '0;
    if (!sub_x) begin
      for (int k = 0; k < PPC; k++) begin
        for (int c = 0; c < 2; c++) begin
          horizontal[k][c] = CHROMA_SUM_W'(in_code[k][comp_of(c)]);
        end
      end
      horizontal_valid = in_lanes;
    end else begin
      for (int i = 0; i < Pairs; i++) begin
        for (int c = 0; c < 2; c++) begin
          if (second_odd) begin
            first  = in_code[2*i][comp_of(c)];
            second = in_code[2*i+1][comp_of(c)];
          end else begin
            first  = i == 0 ? carry_q[c] : in_code[2*i-1][comp_of(c)];
            second = in_code[2*i][comp_of(c)];
          end
          if (siting_x == 2'd1) begin
            horizontal[i][c] = CHROMA_SUM_W'(first) + CHROMA_SUM_W'(second);
          end else begin
            horizontal[i][c] = CHROMA_SUM_W'(take_first_x ? first : second);
          end
        end
        horizontal_valid[i] = second_odd ? in_lanes[2*i+1] : in_lanes[2*i];
      end
    end
  end

  // The last lane may open a pair that the next quad closes
  always_ff @(posedge clk) begin
    if (en && in_valid) begin
      for (int c = 0; c < 2; c++) begin
        carry_q[c] <= in_code[PPC-1][comp_of(c)];
      end
    end
  end

  logic row_first;
  chroma_sum_t [PPC-1:0] horizontal_q;
  logic [PPC-1:0] horizontal_valid_q;
  logic valid_q;
  logic row_first_q;
  logic [ROW_QUAD_W-1:0] row_quad_q;
  logic [PPC-1:0][3:0][CODE_W-1:0] code_q;
  logic [PPC-1:0][3:0][FP16_W-1:0] fp16_q;
  logic [PPC-1:0] lanes_q;
  logic tile_end_q;

  assign row_first = in_across_odd == pair_y_phase;

  always_ff @(posedge clk) begin
    if (en) begin
      horizontal_q <= horizontal;
      horizontal_valid_q <= horizontal_valid;
      valid_q <= in_valid;
      row_first_q <= row_first;
      row_quad_q <= in_row_quad;
      code_q <= in_code;
      fp16_q <= in_fp16;
      lanes_q <= in_lanes;
      tile_end_q <= in_tile_end;
    end
  end

  // Row store of 4:2:0. A row is read as the quad enters stage 1, while the
  // quad before it, possibly the same column of the first row, is written
  // from stage 1; that write is forwarded because the RAM returns undefined
  // data for it.
  logic store_write;
  logic store_read;
  chroma_sum_t [Pairs-1:0] store_wr_data;
  chroma_sum_t [Pairs-1:0] store_rd_data;
  logic bypass_q;
  chroma_sum_t [Pairs-1:0] bypass_data_q;
  chroma_sum_t [Pairs-1:0] stored;

  assign store_write = en && valid_q && sub_y && row_first_q;
  assign store_read = en && in_valid && sub_y && !row_first;
  assign store_wr_data = horizontal_q[Pairs-1:0];

  afl_ram_1r1w #(
      .WIDTH($bits(store_wr_data)),
      .DEPTH(ROW_QUADS)
  ) u_row_store (
      .clk    (clk),
      .wr_en  (store_write),
      .wr_addr(row_quad_q),
      .wr_data(store_wr_data),
      .rd_en  (store_read),
      .rd_addr(in_row_quad),
      .rd_data(store_rd_data)
  );

  always_ff @(posedge clk) begin
    if (store_read) begin
      bypass_q <= store_write && row_quad_q == in_row_quad;
      bypass_data_q <= store_wr_data;
    end
  end

  assign stored = bypass_q ? bypass_data_q : store_rd_data;

  // Stage 2: vertical pairs and rounding
  afl_out_chroma_t [PPC-1:0] result;
  logic [PPC-1:0] result_valid;

  always_comb begin
    result = '0;
    result_valid = horizontal_valid_q;
    for (int i = 0; i < PPC; i++) begin
      for (int c = 0; c < 2; c++) begin
        logic [VerticalW-1:0] total;
        logic [CHROMA_SUM_W-1:0] picked;
        total  = '0;
        picked = horizontal_q[i][c];
        if (sub_y && i < Pairs) begin
          total  = VerticalW'(stored[i%Pairs][c]) + VerticalW'(horizontal_q[i][c]);
          picked = take_first_y ? stored[i%Pairs][c] : horizontal_q[i][c];
        end
        if (!sub_x) begin
          result[i][c] = picked[CODE_W-1:0];
        end else if (sub_y && siting_y == 2'd1) begin
          result[i][c] = siting_x == 2'd1 ? CODE_W'((total + VerticalW'(2)) >> 2) : CODE_W'((total + VerticalW'(1)) >> 1);
        end else begin
          result[i][c] = siting_x == 2'd1 ? CODE_W'((picked + 1'b1) >> 1) : picked[CODE_W-1:0];
        end
      end
    end
    if (sub_y && row_first_q) begin
      result_valid = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      chroma <= result;
      chroma_valid <= result_valid;
      out_code <= code_q;
      out_fp16 <= fp16_q;
      out_lanes <= lanes_q;
      out_tile_end <= tile_end_q;
    end
  end

endmodule
