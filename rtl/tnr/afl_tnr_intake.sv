// TNR intake: turns the tapped FP16 quads into 16-bit codes and writes them
// into the current-frame window of the tile's slot. Quads of the bottom four
// rows of a tile that has a tile below are also written to the apron band as
// one word each, the tile's last one carrying a fence.
module afl_tnr_intake
  import afl_pkg::*;
  import afl_tnr_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      clear,
    input  afl_coord_t                height,
    input  logic                      codes_in,        // the tap carries 16-bit codes, not FP16
    input  logic         [ADDR_W-1:0] apron_addr,
    input  logic         [      31:0] apron_pitch,
    // Tap
    input  logic                      tap_valid,
    output logic                      tap_ready,
    input  afl_tnr_tap_t              tap_data,
    // Tile order
    input  logic         [      31:0] open_count,      // tiles with a slot
    input  logic         [      31:0] walk_started,    // tiles whose walk has begun
    output logic         [      31:0] received_count,
    output logic                      busy,
    // Window write
    output logic                      wr_en,
    output logic         [       2:0] wr_bank,
    output logic         [       7:0] wr_addr,
    output tnr_quad_t                 wr_data,
    // Apron segments
    output logic                      seg_valid,
    input  logic                      seg_ready,
    output afl_wr_seg_t               seg
);

  // Conversion, first half: the value as an integer X / 2^24
  typedef struct packed {
    logic        zero;
    logic        one;
    logic [24:0] scaled;
  } scaled_t;

  function automatic scaled_t to_scaled(input logic [15:0] value);
    scaled_t result;
    logic [4:0] exponent;
    exponent = value[14:10];
    result.zero = value[15] || (exponent == 5'h1F && value[9:0] != '0);
    result.one = !value[15] && exponent >= 5'd15;
    if (exponent == '0) begin
      result.scaled = {15'd0, value[9:0]};
    end else begin
      result.scaled = 25'({1'b1, value[9:0]}) << (exponent - 5'd1);
    end
    return result;
  endfunction

  // Second half: RNE(X x 65535 / 2^24)
  function automatic code16_t to_code(input scaled_t item);
    logic [40:0] product;
    logic [23:0] rest;
    logic [16:0] code;
    logic up;
    product = (41'(item.scaled) << 16) - 41'(item.scaled);
    rest = product[23:0];
    code = product[40:24];
    up = rest > 24'h800000 || (rest == 24'h800000 && code[0]);
    if (item.zero) begin
      return '0;
    end
    if (item.one) begin
      return 16'hFFFF;
    end
    return 16'(code + 17'(up));
  endfunction

  // Input
  logic in_valid;
  logic in_take;
  afl_tnr_tap_t in_item;

  afl_skid #(
      .WIDTH($bits(afl_tnr_tap_t))
  ) u_in_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tap_valid),
      .in_ready (tap_ready),
      .in_data  (tap_data),
      .out_valid(in_valid),
      .out_ready(in_take),
      .out_data (in_item)
  );

  // Tile bookkeeping
  logic [31:0] tile_q;
  afl_coord_t tile_y;
  logic [4:0] row;
  logic has_below;
  logic apron_row;
  logic allowed;
  logic en;

  assign tile_y = in_item.pos.y & ~afl_coord_t'(TILE_H - 1);
  assign row = in_item.pos.y[TILE_Y_BITS-1:0];
  assign has_below = (COORD_W + 1)'(tile_y) + (COORD_W + 1)'(TILE_H) < (COORD_W + 1)'(height);
  assign apron_row = has_below && row >= 5'd28;
  assign allowed = tile_q < open_count && (!apron_row || walk_started >= tile_q);
  assign in_take = in_valid && allowed && en;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      tile_q <= '0;
    end else if (in_take && in_item.pos.tile_end) begin
      tile_q <= tile_q + 32'd1;
    end
  end

  // Stage 1
  logic s1_valid_q;
  scaled_t [3:0][CHANNELS-1:0] s1_scaled_q;
  tnr_quad_t s1_raw_q;
  logic s1_slot_q;
  logic [5:0] s1_win_row_q;
  logic [3:0] s1_quad_q;
  logic s1_apron_q;
  logic s1_fence_q;
  logic [3:0] s1_lanes_q;
  logic [ADDR_W-1:0] s1_apron_base_q;
  logic [ADDR_W-1:0] s1_apron_offset_q;

  // Stage 2
  logic seg_valid_q;
  afl_wr_seg_t seg_q;

  assign en = !seg_valid_q || seg_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      s1_valid_q <= 1'b0;
    end else if (en) begin
      s1_valid_q <= in_take;
    end
  end

  always_ff @(posedge clk) begin
    if (en && in_take) begin
      for (int k = 0; k < 4; k++) begin
        for (int c = 0; c < CHANNELS; c++) begin
          s1_scaled_q[k][c] <= to_scaled(in_item.pixel[k][c]);
          s1_raw_q[k][c] <= in_item.pixel[k][c];
        end
      end
      s1_slot_q <= tile_q[0];
      s1_win_row_q <= 6'(row) + 6'(APRON_ROWS);
      s1_quad_q <= in_item.pos.x[TILE_X_BITS-1:2];
      s1_apron_q <= apron_row;
      s1_fence_q <= in_item.pos.tile_end;
      s1_lanes_q <= in_item.pos.lanes;
      s1_apron_base_q <= apron_addr + ADDR_W'({in_item.pos.x, 3'b000});
      s1_apron_offset_q <= (tile_y[TILE_Y_BITS] ? ADDR_W'(apron_pitch) << 2 : '0)
          + (row[1] ? ADDR_W'(apron_pitch) << 1 : '0) + (row[0] ? ADDR_W'(apron_pitch) : '0);
    end
  end

  // Stage 2: codes, window write and apron segment
  tnr_quad_t codes;
  always_comb begin
    for (int k = 0; k < 4; k++) begin
      for (int c = 0; c < CHANNELS; c++) begin
        codes[k][c] = codes_in ? s1_raw_q[k][c] : to_code(s1_scaled_q[k][c]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      seg_valid_q <= 1'b0;
      wr_en       <= 1'b0;
    end else begin
      wr_en <= en && s1_valid_q;
      if (en) begin
        seg_valid_q <= s1_valid_q && s1_apron_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (en && s1_valid_q) begin
      wr_bank <= 3'(s1_win_row_q % 6'd5);
      wr_addr <= {s1_slot_q, 3'(s1_win_row_q / 6'd5), s1_quad_q};
      wr_data <= codes;
      seg_q.addr <= s1_apron_base_q + s1_apron_offset_q;
      seg_q.fence <= s1_fence_q;
      for (int k = 0; k < 4; k++) begin
        seg_q.data[64*k+:64] <= {16'd0, codes[k][2], codes[k][1], codes[k][0]};
        seg_q.strb[8*k+:8]   <= {8{s1_lanes_q[k]}};
      end
    end
  end

  assign seg_valid = seg_valid_q;
  assign seg = seg_q;
  assign received_count = tile_q;
  assign busy = in_valid || s1_valid_q || seg_valid_q;

endmodule
