// TNR reads for one tile at a time: the previous frame, the previous alpha
// and, below the first tile row, the apron band written by the tile above.
// A tile is opened into a free fetch slot; its row ranges and first
// addresses are worked out over a few cycles, the previous-frame and alpha
// reads start at once, and the apron reads start only when the TNR client
// has completed the fence of the tile above. A slot is ready once all three
// surfaces have returned.
module afl_tnr_fetch
  import afl_pkg::*;
  import afl_tnr_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     clear,
    // Job settings
    input  afl_coord_t                               width,          // W
    input  afl_coord_t                               height,         // H
    input  afl_coord_t                               tile_cols,      // tiles per row
    // Only the surface fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  afl_tnr_cfg_t                             tnr_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // Tile to open
    input  logic                                     open_valid,
    output logic                                     open_ready,
    input  fetch_slot_t                              open_slot,
    input  tnr_tile_t                                open_tile,
    input  logic                   [           31:0] open_index,
    input  logic                   [           31:0] fence_count,
    output logic                   [FETCH_SLOTS-1:0] slot_ready,
    output logic                                     idle,
    // Read clients
           afl_rd_client_if.client                   prev_rd,
           afl_rd_client_if.client                   alpha_rd,
           afl_rd_client_if.client                   apron_rd,
    // Window writes
    output logic                                     prev_wr_en,
    output fetch_slot_t                              prev_wr_slot,
    output logic                   [            5:0] prev_wr_row,
    output logic                   [            3:0] prev_wr_word,
    output logic                   [     AXI_DW-1:0] prev_wr_data,
    output logic                                     alpha_wr_en,
    output fetch_slot_t                              alpha_wr_slot,
    output logic                   [            5:0] alpha_wr_row,
    output logic                   [            3:0] alpha_wr_word,
    output logic                   [     AXI_DW-1:0] alpha_wr_data,
    output logic                                     apron_wr_en,
    output fetch_slot_t                              apron_wr_slot,
    output logic                   [            5:0] apron_wr_row,
    output logic                   [            3:0] apron_wr_word,
    output logic                   [     AXI_DW-1:0] apron_wr_data
);

  typedef enum logic [2:0] {
    FETCH_IDLE,
    FETCH_RANGE,
    FETCH_PRODUCT,
    FETCH_SUM,
    FETCH_LAUNCH
  } fetch_state_e;

  fetch_state_e state_q;
  fetch_slot_t slot_q;
  // The width is taken at opening
  /* verilator lint_off UNUSEDSIGNAL */
  tnr_tile_t tile_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [31:0] index_q;

  // Row ranges
  logic [6:0] tile_w_q;
  logic [5:0] tile_h_q;
  afl_coord_t prev_y0_q;
  afl_coord_t alpha_y0_q;
  logic [5:0] prev_rows_q;
  logic [5:0] prev_row0_q;
  logic [5:0] alpha_row0_q;
  logic band_q;

  // Row offsets: y x pitch as two 16 x 16 products each
  logic [31:0] prev_lo_q;
  logic [31:0] prev_hi_q;
  logic [31:0] alpha_lo_q;
  logic [31:0] alpha_hi_q;
  logic [ADDR_W-1:0] prev_addr_q;
  logic [ADDR_W-1:0] alpha_addr_q;
  logic [ADDR_W-1:0] apron_addr_q;

  // Launch flags per slot
  logic [FETCH_SLOTS-1:0] prev_launched_q;
  logic [FETCH_SLOTS-1:0] alpha_launched_q;
  logic [FETCH_SLOTS-1:0] apron_launched_q;
  logic apron_pending_q;
  fetch_slot_t apron_slot_q;
  logic apron_gate;
  logic [31:0] apron_index_q;

  logic prev_start_ready;
  logic alpha_start_ready;
  logic apron_start_ready;
  logic [FETCH_SLOTS-1:0] prev_done;
  logic [FETCH_SLOTS-1:0] alpha_done;
  logic [FETCH_SLOTS-1:0] apron_done;
  logic prev_idle;
  logic alpha_idle;
  logic apron_idle;
  logic launch;

  assign open_ready = state_q == FETCH_IDLE && !apron_pending_q;
  assign launch = state_q == FETCH_LAUNCH && prev_start_ready && alpha_start_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state_q <= FETCH_IDLE;
    end else begin
      case (state_q)
        FETCH_IDLE:    if (open_valid && open_ready) state_q <= FETCH_RANGE;
        FETCH_RANGE:   state_q <= FETCH_PRODUCT;
        FETCH_PRODUCT: state_q <= FETCH_SUM;
        FETCH_SUM:     state_q <= FETCH_LAUNCH;
        default:       if (launch) state_q <= FETCH_IDLE;
      endcase
    end
  end

  // Ranges
  always_ff @(posedge clk) begin
    if (state_q == FETCH_IDLE && open_valid) begin
      slot_q   <= open_slot;
      tile_q   <= open_tile;
      index_q  <= open_index;
      tile_w_q <= open_tile.last_col ? 7'(width - open_tile.tx) : 7'(TILE_W);
      tile_h_q <= open_tile.last_row ? 6'(height - open_tile.ty) : 6'(TILE_H);
    end
    if (state_q == FETCH_RANGE) begin
      prev_y0_q <= tile_q.ty == '0 ? '0 : tile_q.ty - afl_coord_t'(3);
      alpha_y0_q <= tile_q.ty == '0 ? '0 : tile_q.ty - afl_coord_t'(2);
      prev_row0_q <= tile_q.ty == '0 ? 6'd3 : 6'd0;
      alpha_row0_q <= tile_q.ty == '0 ? 6'd2 : 6'd0;
      prev_rows_q <= tile_h_q + (tile_q.ty == '0 ? 6'd0 : 6'd3);
      band_q <= !tile_q.ty[TILE_Y_BITS];
    end
    if (state_q == FETCH_PRODUCT) begin
      prev_lo_q  <= prev_y0_q * tnr_cfg.prev_pitch[0][15:0];
      prev_hi_q  <= prev_y0_q * tnr_cfg.prev_pitch[0][31:16];
      alpha_lo_q <= alpha_y0_q * tnr_cfg.alpha_pitch[15:0];
      alpha_hi_q <= alpha_y0_q * tnr_cfg.alpha_pitch[31:16];
    end
    if (state_q == FETCH_SUM) begin
      prev_addr_q <= tnr_cfg.prev_addr[0][ADDR_W-1:0] + ADDR_W'(prev_lo_q)
          + (ADDR_W'(prev_hi_q) << 16) + ADDR_W'({tile_q.tx, 2'b00});
      alpha_addr_q <= tnr_cfg.prev_alpha_addr[ADDR_W-1:0] + ADDR_W'(alpha_lo_q)
          + (ADDR_W'(alpha_hi_q) << 16) + ADDR_W'({tile_q.tx, 1'b0});
    end
  end

  // Alpha rows: ty - 2 (or 0) to ty + 29, or to H - 1 at the bottom
  logic [5:0] alpha_rows;
  always_comb begin
    if (tile_q.last_row) begin
      alpha_rows = tile_h_q + (tile_q.ty == '0 ? 6'd0 : 6'd2);
    end else begin
      alpha_rows = tile_q.ty == '0 ? 6'd30 : 6'd32;
    end
  end

  // Apron: waits for the fence of the tile above
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      apron_pending_q <= 1'b0;
    end else if (launch && tile_q.ty != '0) begin
      apron_pending_q <= 1'b1;
    end else if (apron_pending_q && apron_gate && apron_start_ready) begin
      apron_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (launch) begin
      apron_slot_q <= slot_q;
      apron_index_q <= index_q - 32'(tile_cols) + 32'd1;
      apron_addr_q <= tnr_cfg.apron_addr[ADDR_W-1:0]
          + (band_q ? ADDR_W'(tnr_cfg.apron_pitch) << 2 : '0)
          + ADDR_W'({tile_q.tx, 3'b000});
    end
  end

  assign apron_gate = fence_count >= apron_index_q;

  // Launch bookkeeping
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      prev_launched_q  <= '0;
      alpha_launched_q <= '0;
      apron_launched_q <= '0;
    end else begin
      if (state_q == FETCH_IDLE && open_valid && open_ready) begin
        prev_launched_q[open_slot]  <= 1'b0;
        alpha_launched_q[open_slot] <= 1'b0;
        apron_launched_q[open_slot] <= 1'b0;
      end
      if (launch) begin
        prev_launched_q[slot_q]  <= 1'b1;
        alpha_launched_q[slot_q] <= 1'b1;
        if (tile_q.ty == '0) begin
          apron_launched_q[slot_q] <= 1'b1;
        end
      end
      if (apron_pending_q && apron_gate && apron_start_ready) begin
        apron_launched_q[apron_slot_q] <= 1'b1;
      end
    end
  end

  assign slot_ready = prev_launched_q & alpha_launched_q & apron_launched_q
      & prev_done & alpha_done & apron_done;
  assign idle = state_q == FETCH_IDLE && !apron_pending_q && prev_idle && alpha_idle && apron_idle;

  // Clients
  afl_tnr_rd_rows u_prev (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .start      (launch),
      .start_ready(prev_start_ready),
      .start_slot (slot_q),
      .start_addr (prev_addr_q),
      .pitch      (tnr_cfg.prev_pitch[0]),
      .start_row  (prev_row0_q),
      .rows       (prev_rows_q),
      .words      (5'((tile_w_q + 7'd7) >> 3)),
      .slot_done  (prev_done),
      .idle       (prev_idle),
      .rd         (prev_rd),
      .wr_en      (prev_wr_en),
      .wr_slot    (prev_wr_slot),
      .wr_row     (prev_wr_row),
      .wr_word    (prev_wr_word),
      .wr_data    (prev_wr_data)
  );

  afl_tnr_rd_rows u_alpha (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .start      (launch),
      .start_ready(alpha_start_ready),
      .start_slot (slot_q),
      .start_addr (alpha_addr_q),
      .pitch      (tnr_cfg.alpha_pitch),
      .start_row  (alpha_row0_q),
      .rows       (alpha_rows),
      .words      (5'((tile_w_q + 7'd15) >> 4)),
      .slot_done  (alpha_done),
      .idle       (alpha_idle),
      .rd         (alpha_rd),
      .wr_en      (alpha_wr_en),
      .wr_slot    (alpha_wr_slot),
      .wr_row     (alpha_wr_row),
      .wr_word    (alpha_wr_word),
      .wr_data    (alpha_wr_data)
  );

  afl_tnr_rd_rows u_apron (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .start      (apron_pending_q && apron_gate),
      .start_ready(apron_start_ready),
      .start_slot (apron_slot_q),
      .start_addr (apron_addr_q),
      .pitch      (tnr_cfg.apron_pitch),
      .start_row  (6'd0),
      .rows       (6'd4),
      .words      (5'((8'(tile_w_q) + 8'd3) >> 2)),
      .slot_done  (apron_done),
      .idle       (apron_idle),
      .rd         (apron_rd),
      .wr_en      (apron_wr_en),
      .wr_slot    (apron_wr_slot),
      .wr_row     (apron_wr_row),
      .wr_word    (apron_wr_word),
      .wr_data    (apron_wr_data)
  );

endmodule
