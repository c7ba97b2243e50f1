// TNR walker: for each tile it walks the output quads, two pixels left and
// above the tile, row by row, and reads one new window quad per clock from
// every row bank. The quad to its left is the one read the clock before, or
// at the start of a row the last quad of the previous tile, kept in side
// buffers that the walker fills from its own reads. Rows and columns outside
// the image are replaced by the nearest inside, which gives edge replication.
module afl_tnr_walk
  import afl_pkg::*;
  import afl_tnr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input afl_coord_t width,
    input afl_coord_t height,
    input afl_bit_pad_e bit_pad,
    input afl_format_e format,
    // Tile to walk
    input logic tile_valid,  // received and fetched
    input tnr_tile_t tile,
    input fetch_slot_t fetch_slot,
    input logic room,  // downstream can take a quad
    output logic [31:0] started_count,
    output logic [31:0] done_count,
    output logic tile_done,
    output logic busy,
    // Window reads
    output logic issued,  // a quad entered the walk, for the FIFO credit
    output logic rd_en,
    output logic [CUR_BANKS-1:0][7:0] cur_rd_addr,
    output apron_addr_t apron_rd_addr,
    output prev_addr_t [PREV_BANKS-1:0] prev_rd_addr,
    output alpha_addr_t alpha_rd_addr,
    input tnr_quad_t [CUR_BANKS-1:0] cur_rd_data,
    input tnr_quad_t [APRON_ROWS-1:0] apron_rd_data,
    input logic [PREV_BANKS-1:0][AXI_DW-1:0] prev_rd_data,
    input logic [AXI_DW-1:0] alpha_rd_data,
    // Neighbourhoods
    output logic hood_valid,
    output tnr_hood_t hood
);

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_SETUP,
    WALK_RUN
  } walk_state_e;

  typedef struct packed {
    logic                    slot;
    logic [5:0]              j;
    logic [4:0]              k;
    logic                    row_end;
    logic                    tile_last;
    afl_coord_t              tx;
    afl_coord_t              ty;
    logic [5:0]              row_lo;
    logic [5:0]              row_hi;
    logic [5:0]              prev_lo;
    logic [5:0]              prev_hi;
    logic [6:0]              col_lo;
    logic [6:0]              col_hi;
    logic signed [COORD_W:0] out_x1;     // first column after the tile's output
  } meta_t;

  walk_state_e state_q;
  logic [31:0] tile_index_q;
  tnr_tile_t tile_q;
  logic [5:0] j_q;
  logic [4:0] k_q;
  logic [5:0] j_end_q;
  logic [4:0] k_end_q;
  meta_t meta;
  fetch_slot_t fetch_slot_q;
  logic issue;
  logic row_end;
  logic tile_last;

  logic [6:0] tile_w;
  logic [5:0] tile_h;
  assign tile_w = tile_q.last_col ? 7'(width - tile_q.tx) : 7'(TILE_W);
  assign tile_h = tile_q.last_row ? 6'(height - tile_q.ty) : 6'(TILE_H);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state_q <= WALK_IDLE;
      tile_index_q <= '0;
    end else begin
      case (state_q)
        WALK_IDLE:  if (tile_valid) state_q <= WALK_SETUP;
        WALK_SETUP: state_q <= WALK_RUN;
        default: begin
          if (issue && tile_last) begin
            state_q <= WALK_IDLE;
            tile_index_q <= tile_index_q + 32'd1;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == WALK_IDLE && tile_valid) begin
      tile_q <= tile;
    end
    if (state_q == WALK_SETUP) begin
      meta.j <= '0;
      meta.k <= '0;
      meta.row_end <= 1'b0;
      meta.tile_last <= 1'b0;
      meta.slot <= tile_index_q[0];
      fetch_slot_q <= fetch_slot;
      meta.tx <= tile_q.tx;
      meta.ty <= tile_q.ty;
      meta.row_lo <= tile_q.ty == '0 ? 6'd4 : 6'd0;
      meta.row_hi <= tile_h + 6'd3;
      meta.prev_lo <= tile_q.ty == '0 ? 6'd3 : 6'd0;
      meta.prev_hi <= tile_h + 6'd2;
      meta.col_lo <= tile_q.tx == '0 ? 7'd4 : 7'd0;
      meta.col_hi <= tile_w + 7'd3;
      meta.out_x1 <= tile_q.last_col ? (COORD_W + 1)'(width) : (COORD_W + 1)'(tile_q.tx) + 17'sd62;
      j_end_q <= tile_q.last_row ? tile_h + 6'd1 : 6'd31;
      k_end_q <= tile_q.last_col ? 5'((tile_w + 7'd1) >> 2) : 5'd15;
    end
  end

  assign row_end = k_q == k_end_q;
  assign tile_last = row_end && j_q == j_end_q;
  assign issue = state_q == WALK_RUN && room;

  always_ff @(posedge clk) begin
    if (state_q == WALK_SETUP) begin
      j_q <= tile_q.ty == '0 ? 6'd2 : 6'd0;
      k_q <= '0;
    end else if (issue) begin
      if (row_end) begin
        k_q <= '0;
        j_q <= j_q + 6'd1;
      end else begin
        k_q <= k_q + 5'd1;
      end
    end
  end

  assign started_count = tile_index_q + 32'(state_q != WALK_IDLE);
  assign done_count = tile_index_q;
  assign tile_done = issue && tile_last;
  assign issued = issue;

  // Read addresses, registered because each drives a row of RAM macros
  logic [CUR_BANKS-1:0][7:0] cur_addr;
  prev_addr_t [PREV_BANKS-1:0] prev_addr;
  apron_addr_t apron_addr;
  alpha_addr_t alpha_addr;

  always_comb begin
    for (int b = 0; b < CUR_BANKS; b++) begin
      logic [5:0] row;
      // The row of bank b among j to j + 4
      row = j_q + 6'((6'(b) + 6'd5 - 6'(j_q % 6'd5)) % 6'd5);
      cur_addr[b] = {meta.slot, 3'(row / 6'd5), k_q[3:0]};
    end
    for (int b = 0; b < PREV_BANKS; b++) begin
      logic [5:0] row;
      row = j_q + 6'((6'(b) + 6'd3 - 6'(j_q % 6'd3)) % 6'd3);
      prev_addr[b] = prev_address(fetch_slot_q, 4'(row / 6'd3), k_q[3:1]);
    end
    apron_addr = apron_address(fetch_slot_q, k_q[3:0]);
    alpha_addr = alpha_address(fetch_slot_q, j_q, 2'(({k_q, 2'b00} + 7'd1) >> 4));
  end

  // Address stage
  logic  a_valid_q;
  meta_t a_meta_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      a_valid_q <= 1'b0;
    end else begin
      a_valid_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      cur_rd_addr <= cur_addr;
      prev_rd_addr <= prev_addr;
      apron_rd_addr <= apron_addr;
      alpha_rd_addr <= alpha_addr;
      a_meta_q <= meta;
      a_meta_q.j <= j_q;
      a_meta_q.k <= k_q;
      a_meta_q.row_end <= row_end;
      a_meta_q.tile_last <= tile_last;
    end
  end

  assign rd_en = a_valid_q;

  // Read stage
  logic  r_valid_q;
  meta_t r_meta_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= a_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid_q) begin
      r_meta_q <= a_meta_q;
    end
  end

  // New quad of each window row
  tnr_quad_t [4:0] cur_new;
  logic [2:0][RAW_QUAD_W-1:0] prev_new;
  always_comb begin
    for (int i = 0; i < 5; i++) begin
      logic [5:0] row;
      row = r_meta_q.j + 6'(i);
      cur_new[i] = row < 6'(APRON_ROWS) ? apron_rd_data[row[1:0]] : cur_rd_data[row%6'd5];
    end
    for (int i = 0; i < 3; i++) begin
      logic [5:0] row;
      logic [AXI_DW-1:0] word;
      row = r_meta_q.j + 6'(i);
      word = prev_rd_data[row%6'd3];
      prev_new[i] = r_meta_q.k[0] ? word[AXI_DW-1-:RAW_QUAD_W] : word[RAW_QUAD_W-1:0];
    end
  end

  // Side buffers: the last window quad of the previous tile. They are banked
  // by row like the window, so each bank is a small flop array and the five
  // rows of a window come from five banks.
  // Here and in the hood below, the limits on indexes are never reached. They
  // only keep each read inside its array for synthesis.
  localparam int unsigned CurSideLines = (WIN_ROWS + CUR_BANKS - 1) / CUR_BANKS;
  localparam int unsigned PrevSideLines = (PREV_ROWS + PREV_BANKS - 1) / PREV_BANKS;

  logic [1:0][15:0] alpha_side_q[OUT_ROWS_MAX];
  logic capture;
  tnr_quad_t [CUR_BANKS-1:0] cur_side;
  logic [PREV_BANKS-1:0][RAW_QUAD_W-1:0] prev_side;
  assign capture = r_valid_q && r_meta_q.k == 5'd15;

  for (genvar b = 0; b < CUR_BANKS; b++) begin : g_cur_side
    tnr_quad_t side_q[CurSideLines];
    logic [5:0] row;
    logic [2:0] offset;

    // The row of this bank among j to j + 4
    assign offset = 3'((6'(b) + 6'd5 - 6'(r_meta_q.j % 6'd5)) % 6'd5);
    assign row = r_meta_q.j + 6'(offset);
    assign cur_side[b] = 32'(row) < WIN_ROWS ? side_q[3'(row/6'd5)] : '0;

    always_ff @(posedge clk) begin
      if (capture && (offset == '0 || r_meta_q.tile_last) && 32'(row) < WIN_ROWS) begin
        side_q[3'(row/6'd5)] <= cur_new[(offset>3'd4)?3'd4 : offset];
      end
    end
  end

  for (genvar b = 0; b < PREV_BANKS; b++) begin : g_prev_side
    logic [RAW_QUAD_W-1:0] side_q[PrevSideLines];
    logic [5:0] row;
    logic [1:0] offset;
    logic [3:0] line;

    assign offset = 2'((6'(b) + 6'd3 - 6'(r_meta_q.j % 6'd3)) % 6'd3);
    assign row = r_meta_q.j + 6'(offset);
    assign line = 4'(row / 6'd3);
    assign prev_side[b] = 32'(row) < PREV_ROWS ? side_q[(line>4'd11)?4'd11 : line] : '0;

    always_ff @(posedge clk) begin
      if (capture && (offset == '0 || r_meta_q.tile_last) && 32'(row) < PREV_ROWS) begin
        side_q[line] <= prev_new[(offset>2'd2)?2'd2 : offset];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (capture && 32'(r_meta_q.j) < OUT_ROWS_MAX) begin
      alpha_side_q[r_meta_q.j] <= alpha_rd_data[AXI_DW-1-:32];
    end
  end

  // Quad to the left
  tnr_quad_t [4:0] cur_left_q;
  logic [2:0][RAW_QUAD_W-1:0] prev_left_q;
  logic [AXI_DW-1:0] alpha_left_q;
  tnr_quad_t [4:0] cur_left;
  logic [2:0][RAW_QUAD_W-1:0] prev_left;
  logic [1:0][15:0] alpha_side;

  always_comb begin
    for (int i = 0; i < 5; i++) begin
      logic [5:0] row;
      row = r_meta_q.j + 6'(i);
      cur_left[i] = r_meta_q.k == '0 ? cur_side[3'(row%6'd5)] : cur_left_q[i];
    end
    for (int i = 0; i < 3; i++) begin
      logic [5:0] row;
      row = r_meta_q.j + 6'(i);
      prev_left[i] = r_meta_q.k == '0 ? prev_side[2'(row%6'd3)] : prev_left_q[i];
    end
    alpha_side = 32'(r_meta_q.j) < OUT_ROWS_MAX ? alpha_side_q[r_meta_q.j] : '0;
  end

  always_ff @(posedge clk) begin
    if (r_valid_q) begin
      cur_left_q   <= cur_new;
      prev_left_q  <= prev_new;
      alpha_left_q <= alpha_rd_data;
    end
  end

  // Raw window, registered
  logic w_valid_q;
  // The slot and the tile's last flag are not needed after the reads
  /* verilator lint_off UNUSEDSIGNAL */
  meta_t w_meta_q;
  /* verilator lint_on UNUSEDSIGNAL */
  tnr_pix_t [4:0][7:0] w_cur_q;
  logic [2:0][7:0][31:0] w_prev_q;
  logic [3:0][15:0] w_alpha_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      w_valid_q <= 1'b0;
    end else begin
      w_valid_q <= r_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid_q) begin
      w_meta_q <= r_meta_q;
      for (int i = 0; i < 5; i++) begin
        for (int m = 0; m < 4; m++) begin
          w_cur_q[i][m]   <= cur_left[i][m];
          w_cur_q[i][m+4] <= cur_new[i][m];
        end
      end
      for (int i = 0; i < 3; i++) begin
        for (int m = 0; m < 4; m++) begin
          w_prev_q[i][m]   <= prev_left[i][32*m+:32];
          w_prev_q[i][m+4] <= prev_new[i][32*m+:32];
        end
      end
      // Alpha columns 4k - 2 to 4k + 1 of the tile
      for (int i = 0; i < 4; i++) begin
        int column;
        int word;
        column = 4 * int'(r_meta_q.k) - 2 + i;
        word   = (4 * int'(r_meta_q.k) + 1) >> 4;
        if (column < 0) begin
          w_alpha_q[i] <= alpha_side[i];
        end else if (word > 3 || (column >> 4) != word) begin
          w_alpha_q[i] <= alpha_left_q[16*(column&15)+:16];
        end else begin
          w_alpha_q[i] <= alpha_rd_data[16*(column&15)+:16];
        end
      end
    end
  end

  // Clamp to the image and unpack the previous frame
  function automatic tnr_pix_t unpack(input logic [31:0] raw, input afl_format_e fmt,
                                      input afl_bit_pad_e pad);
    tnr_pix_t pixel;
    logic [2:0][9:0] value10;
    logic [2:0][7:0] value8;
    logic ten;
    logic replicate;
    ten = fmt == FMT_A2R10G10B10;
    replicate = pad != BIT_PAD_ZERO;
    value10 = {raw[9:0], raw[19:10], raw[29:20]};
    case (fmt)
      FMT_A8B8G8R8: value8 = {raw[23:16], raw[15:8], raw[7:0]};
      FMT_A8R8G8B8: value8 = {raw[7:0], raw[15:8], raw[23:16]};
      FMT_B8G8R8A8: value8 = {raw[31:24], raw[23:16], raw[15:8]};
      default: value8 = {raw[15:8], raw[23:16], raw[31:24]};
    endcase
    for (int c = 0; c < CHANNELS; c++) begin
      if (ten) begin
        pixel[c] = replicate ? {value10[c], value10[c][9:4]} : {value10[c], 6'd0};
      end else begin
        pixel[c] = replicate ? {value8[c], value8[c]} : {value8[c], 8'd0};
      end
    end
    return pixel;
  endfunction

  function automatic int unsigned clamp_index(input int value, input int low, input int high,
                                              input int base);
    int clamped;
    clamped = value < low ? low : (value > high ? high : value);
    return unsigned'(clamped - base);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      hood_valid <= 1'b0;
    end else begin
      hood_valid <= w_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (w_valid_q) begin
      for (int i = 0; i < 5; i++) begin
        for (int m = 0; m < 8; m++) begin
          int unsigned row;
          int unsigned column;
          row = clamp_index(int'(w_meta_q.j) + i, int'(w_meta_q.row_lo), int'(w_meta_q.row_hi),
                            int'(w_meta_q.j));
          column = clamp_index(
            4 * int'(w_meta_q.k) + m,
            int'(w_meta_q.col_lo),
            int'(w_meta_q.col_hi),
            4 * int'(w_meta_q.k)
          );
          hood.cur[i][m] <= w_cur_q[(row>4)?4 : row][(column>7)?7 : column];
        end
      end
      for (int i = 0; i < 3; i++) begin
        for (int m = 0; m < 8; m++) begin
          int unsigned row;
          int unsigned column;
          row = clamp_index(int'(w_meta_q.j) + i, int'(w_meta_q.prev_lo), int'(w_meta_q.prev_hi),
                            int'(w_meta_q.j));
          column = clamp_index(
            4 * int'(w_meta_q.k) + m,
            int'(w_meta_q.col_lo),
            int'(w_meta_q.col_hi),
            4 * int'(w_meta_q.k)
          );
          hood.prev[i][m] <= unpack(
              w_prev_q[(row>2)?2 : row][(column>7)?7 : column], format, bit_pad
          );
        end
      end
      for (int i = 0; i < 4; i++) begin
        hood.prev_alpha[i] <= w_alpha_q[i][ALPHA_W-1:0];
      end
      hood.x <= (COORD_W + 1)'(w_meta_q.tx) + (COORD_W + 1)'({w_meta_q.k, 2'b00}) - 17'sd2;
      hood.y <= w_meta_q.ty + afl_coord_t'(w_meta_q.j) - afl_coord_t'(2);
      hood.row_end <= w_meta_q.row_end;
      for (int i = 0; i < 4; i++) begin
        logic signed [COORD_W:0] column;
        column = (COORD_W + 1)'(w_meta_q.tx) + (COORD_W + 1)'({w_meta_q.k, 2'b00})
            - 17'sd2 + (COORD_W + 1)'(i);
        hood.lanes[i] <= column >= 0 && column < w_meta_q.out_x1;
      end
    end
  end

  assign busy = state_q != WALK_IDLE || a_valid_q || r_valid_q || w_valid_q;

endmodule
