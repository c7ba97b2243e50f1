// Temporal noise reduction. We open the tiles of the image in raster order
// into three fetch slots, up to three tiles ahead of the walker: opening a
// tile starts its previous-frame, alpha and apron reads. The intake writes
// the tapped quads of a tile into one of two current-frame slots once the
// walk two tiles before it has finished. The walker takes a
// tile once it is complete and its reads have returned, and feeds one
// output quad per clock through the arithmetic to the writer.
module afl_tnr
  import afl_pkg::*;
  import afl_tnr_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
          afl_cfg_if.unit         cfg,
          afl_stream_if.sink      tap_in,
          afl_rd_client_if.client prev_rd,
          afl_rd_client_if.client alpha_rd,
          afl_rd_client_if.client apron_rd,
          afl_wr_client_if.client tnr_wr,
          afl_wr_client_if.client alpha_wr,
          afl_status_if.tnr       status
);

  localparam int unsigned FifoDepth = 32;
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);

  // Stream ends, also seen by the bound checker
  logic tap_valid;
  logic tap_ready;
  afl_tnr_tap_t tap_data;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic enable;
  logic prev_req_valid;
  logic alpha_req_valid;
  logic apron_req_valid;
  logic tnr_seg_valid;
  logic alpha_seg_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  assign tap_valid = tap_in.valid;
  assign tap_data = tap_in.data;
  assign tap_in.ready = tap_ready;
  assign prev_req_valid = prev_rd.req_valid;
  assign alpha_req_valid = alpha_rd.req_valid;
  assign apron_req_valid = apron_rd.req_valid;
  assign tnr_seg_valid = tnr_wr.seg_valid;
  assign alpha_seg_valid = alpha_wr.seg_valid;

  // Job settings
  // Only the TNR, image size and job controls are read
  /* verilator lint_off UNUSEDSIGNAL */
  afl_desc_t desc;
  /* verilator lint_on UNUSEDSIGNAL */
  afl_tnr_cfg_t tnr_cfg;
  afl_coord_t width;
  afl_coord_t height;
  afl_coord_t tile_cols;
  logic clear;

  assign desc = cfg.cfg;
  assign tnr_cfg = desc.tnr;
  assign enable = HAS_TNR && tnr_cfg.ctrl.enable;
  assign clear = cfg.job_start;

  always_ff @(posedge clk) begin
    width <= desc.out.img_width + 1'b1;
    height <= desc.out.img_height + 1'b1;
    tile_cols <= (desc.out.img_width >> TILE_X_BITS) + 1'b1;
  end

  // Tile opening
  logic [31:0] open_count_q;
  afl_coord_t open_x_q;
  afl_coord_t open_y_q;
  tnr_tile_t open_tile;
  tnr_tile_t slot_tile_q[FETCH_SLOTS];
  fetch_slot_t open_slot_q;
  fetch_slot_t walk_slot_q;
  logic [31:0] intake_limit;
  logic open_valid;
  logic open_ready;
  logic open_take;
  logic [31:0] walk_started;
  logic [31:0] walk_done;
  logic [31:0] received_count;
  logic [FETCH_SLOTS-1:0] slot_ready;
  logic fetch_idle;

  assign open_tile = '{
          tx: open_x_q,
          ty: open_y_q,
          last_col: (COORD_W + 1)'(open_x_q) + (COORD_W + 1)'(TILE_W) >= (COORD_W + 1)'(width),
          last_row: (COORD_W + 1)'(open_y_q) + (COORD_W + 1)'(TILE_H) >= (COORD_W + 1)'(height)
      };
  assign open_valid = enable && cfg.job_active && !clear && open_y_q < height
      && open_count_q < walk_done + 32'(FETCH_SLOTS);
  assign open_take = open_valid && open_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      open_count_q <= '0;
      open_slot_q <= '0;
      open_x_q <= '0;
      open_y_q <= '0;
    end else if (open_take) begin
      open_count_q <= open_count_q + 32'd1;
      open_slot_q  <= open_slot_q == fetch_slot_t'(FETCH_SLOTS - 1) ? '0 : open_slot_q + 1'b1;
      if (open_tile.last_col) begin
        open_x_q <= '0;
        open_y_q <= open_y_q + afl_coord_t'(TILE_H);
      end else begin
        open_x_q <= open_x_q + afl_coord_t'(TILE_W);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (open_take) begin
      slot_tile_q[open_slot_q] <= open_tile;
    end
  end

  // Fences completed on the TNR client, one per tile with an apron write
  logic [31:0] fence_count_q;
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      fence_count_q <= '0;
    end else if (tnr_wr.fence_done) begin
      fence_count_q <= fence_count_q + 32'd1;
    end
  end

  // Reads
  logic prev_wr_en;
  fetch_slot_t prev_wr_slot;
  logic [5:0] prev_wr_row;
  logic [3:0] prev_wr_word;
  logic [AXI_DW-1:0] prev_wr_data;
  logic alpha_wr_en;
  fetch_slot_t alpha_wr_slot;
  logic [5:0] alpha_wr_row;
  logic [3:0] alpha_wr_word;
  logic [AXI_DW-1:0] alpha_wr_data;
  logic apron_wr_en;
  fetch_slot_t apron_wr_slot;
  logic [5:0] apron_wr_row;
  logic [3:0] apron_wr_word;
  logic [AXI_DW-1:0] apron_wr_data;
  logic chroma_wr_en;
  fetch_slot_t chroma_wr_slot;
  logic [5:0] chroma_wr_row;
  logic [3:0] chroma_wr_word;
  logic chroma_wr_plane;
  logic [AXI_DW-1:0] chroma_wr_data;

  afl_tnr_fetch u_fetch (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .width          (width),
      .height         (height),
      .tile_cols      (tile_cols),
      .tnr_cfg        (tnr_cfg),
      .open_valid     (open_valid),
      .open_ready     (open_ready),
      .open_slot      (open_slot_q),
      .open_tile      (open_tile),
      .open_index     (open_count_q),
      .fence_count    (fence_count_q),
      .slot_ready     (slot_ready),
      .idle           (fetch_idle),
      .prev_rd        (prev_rd),
      .alpha_rd       (alpha_rd),
      .apron_rd       (apron_rd),
      .prev_wr_en     (prev_wr_en),
      .prev_wr_slot   (prev_wr_slot),
      .prev_wr_row    (prev_wr_row),
      .prev_wr_word   (prev_wr_word),
      .prev_wr_data   (prev_wr_data),
      .alpha_wr_en    (alpha_wr_en),
      .alpha_wr_slot  (alpha_wr_slot),
      .alpha_wr_row   (alpha_wr_row),
      .alpha_wr_word  (alpha_wr_word),
      .alpha_wr_data  (alpha_wr_data),
      .apron_wr_en    (apron_wr_en),
      .apron_wr_slot  (apron_wr_slot),
      .apron_wr_row   (apron_wr_row),
      .apron_wr_word  (apron_wr_word),
      .apron_wr_data  (apron_wr_data),
      .chroma_wr_en   (chroma_wr_en),
      .chroma_wr_slot (chroma_wr_slot),
      .chroma_wr_row  (chroma_wr_row),
      .chroma_wr_word (chroma_wr_word),
      .chroma_wr_plane(chroma_wr_plane),
      .chroma_wr_data (chroma_wr_data)
  );

  // Intake
  logic cur_wr_en;
  logic [2:0] cur_wr_bank;
  logic [7:0] cur_wr_addr;
  tnr_quad_t cur_wr_data;
  logic apron_seg_valid;
  logic apron_seg_ready;
  afl_wr_seg_t apron_seg;
  logic intake_busy;

  afl_tnr_intake u_intake (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .height(height),
      .codes_in(desc.out.ctrl.oetf_en && desc.out.hub.tnr_src inside {OUTHUB_OETF, OUTHUB_OCSC1}),
      .apron_addr(tnr_cfg.apron_addr[ADDR_W-1:0]),
      .apron_pitch(tnr_cfg.apron_pitch),
      .tap_valid(tap_valid),
      .tap_ready(tap_ready),
      .tap_data(tap_data),
      .open_count(intake_limit),
      .walk_started(walk_started),
      .received_count(received_count),
      .busy(intake_busy),
      .wr_en(cur_wr_en),
      .wr_bank(cur_wr_bank),
      .wr_addr(cur_wr_addr),
      .wr_data(cur_wr_data),
      .seg_valid(apron_seg_valid),
      .seg_ready(apron_seg_ready),
      .seg(apron_seg)
  );

  // Window
  logic rd_en;
  logic walk_issued;
  logic [CUR_BANKS-1:0][7:0] cur_rd_addr;
  apron_addr_t apron_rd_addr;
  prev_addr_t [PREV_BANKS-1:0] prev_rd_addr;
  alpha_addr_t alpha_rd_addr;
  tnr_quad_t [CUR_BANKS-1:0] cur_rd_data;
  tnr_quad_t [APRON_ROWS-1:0] apron_rd_data;
  logic [PREV_BANKS-1:0][AXI_DW-1:0] prev_rd_data;
  logic [AXI_DW-1:0] alpha_rd_data;
  chroma_u_addr_t [PREV_BANKS-1:0][1:0] u_rd_addr;
  chroma_v_addr_t [PREV_BANKS-1:0][1:0] v_rd_addr;
  logic [PREV_BANKS-1:0][1:0][AXI_DW-1:0] u_rd_data;
  logic [PREV_BANKS-1:0][1:0][AXI_DW-1:0] v_rd_data;

  afl_tnr_window u_window (
      .clk            (clk),
      .rst_n          (rst_n),
      .cur_wr_en      (cur_wr_en),
      .cur_wr_bank    (cur_wr_bank),
      .cur_wr_addr    (cur_wr_addr),
      .cur_wr_data    (cur_wr_data),
      .apron_wr_en    (apron_wr_en),
      .apron_wr_slot  (apron_wr_slot),
      .apron_wr_row   (apron_wr_row),
      .apron_wr_word  (apron_wr_word),
      .apron_wr_data  (apron_wr_data),
      .prev_wr_en     (prev_wr_en),
      .prev_wr_slot   (prev_wr_slot),
      .prev_wr_row    (prev_wr_row),
      .prev_wr_word   (prev_wr_word),
      .prev_wr_data   (prev_wr_data),
      .alpha_wr_en    (alpha_wr_en),
      .alpha_wr_slot  (alpha_wr_slot),
      .alpha_wr_row   (alpha_wr_row),
      .alpha_wr_word  (alpha_wr_word),
      .alpha_wr_data  (alpha_wr_data),
      .chroma_wr_en   (chroma_wr_en),
      .chroma_wr_slot (chroma_wr_slot),
      .chroma_wr_row  (chroma_wr_row),
      .chroma_wr_word (chroma_wr_word),
      .chroma_wr_plane(chroma_wr_plane),
      .chroma_wr_data (chroma_wr_data),
      .rd_en          (rd_en),
      .cur_rd_addr    (cur_rd_addr),
      .apron_rd_addr  (apron_rd_addr),
      .prev_rd_addr   (prev_rd_addr),
      .alpha_rd_addr  (alpha_rd_addr),
      .cur_rd_data    (cur_rd_data),
      .apron_rd_data  (apron_rd_data),
      .prev_rd_data   (prev_rd_data),
      .alpha_rd_data  (alpha_rd_data),
      .u_rd_addr      (u_rd_addr),
      .v_rd_addr      (v_rd_addr),
      .u_rd_data      (u_rd_data),
      .v_rd_data      (v_rd_data)
  );

  // Walker
  logic tile_valid;
  logic room;
  logic walk_busy;
  logic walk_step;
  logic hood_valid;
  tnr_hood_t hood;
  logic [FifoCountW-1:0] fifo_count;
  logic [FifoCountW:0] in_flight_q;
  logic result_valid;

  // The walk slot never passes 2; the limit on the index only says so
  assign tile_valid = received_count > walk_done && slot_ready[(walk_slot_q > 2'd2) ? 2'd2 : walk_slot_q];
  assign intake_limit = open_count_q < walk_done + 32'(SLOTS) ? open_count_q : walk_done + 32'(SLOTS);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      walk_slot_q <= '0;
    end else if (walk_step) begin
      walk_slot_q <= walk_slot_q == fetch_slot_t'(FETCH_SLOTS - 1) ? '0 : walk_slot_q + 1'b1;
    end
  end
  assign room = 32'(in_flight_q) + 32'(fifo_count) < FifoDepth;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + (FifoCountW + 1)'(walk_issued) - (FifoCountW + 1)'(result_valid);
    end
  end

  afl_tnr_walk u_walk (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .width        (width),
      .height       (height),
      .bit_pad      (tnr_cfg.out.bit_pad_mode),
      .format       (tnr_cfg.out.pixel_format),
      .siting_x     (tnr_cfg.out.chroma_loc_h),
      .siting_y     (tnr_cfg.out.chroma_loc_v),
      .tile_valid   (tile_valid),
      .tile         (slot_tile_q[(walk_slot_q>2'd2)?2'd2 : walk_slot_q]),
      .fetch_slot   (walk_slot_q),
      .room         (room),
      .started_count(walk_started),
      .done_count   (walk_done),
      .tile_done    (walk_step),
      .busy         (walk_busy),
      .issued       (walk_issued),
      .rd_en        (rd_en),
      .cur_rd_addr  (cur_rd_addr),
      .apron_rd_addr(apron_rd_addr),
      .prev_rd_addr (prev_rd_addr),
      .alpha_rd_addr(alpha_rd_addr),
      .cur_rd_data  (cur_rd_data),
      .apron_rd_data(apron_rd_data),
      .prev_rd_data (prev_rd_data),
      .alpha_rd_data(alpha_rd_data),
      .u_rd_addr    (u_rd_addr),
      .v_rd_addr    (v_rd_addr),
      .u_rd_data    (u_rd_data),
      .v_rd_data    (v_rd_data),
      .hood_valid   (hood_valid),
      .hood         (hood)
  );

  // Arithmetic
  tnr_result_t result;
  logic [2:0][ADDR_W-1:0] tnr_row_addr;
  logic [ADDR_W-1:0] alpha_row_addr;

  afl_tnr_core u_core (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .tnr_cfg       (tnr_cfg),
      .seed          (desc.out.random_seed),
      .hood_valid    (hood_valid),
      .hood          (hood),
      .result_valid  (result_valid),
      .result        (result),
      .tnr_row_addr  (tnr_row_addr),
      .alpha_row_addr(alpha_row_addr)
  );

  // Writes
  logic writer_idle;

  afl_tnr_writer #(
      .FIFO_DEPTH(FifoDepth)
  ) u_writer (
      .clk           (clk),
      .rst_n         (rst_n),
      .result_valid  (result_valid),
      .result        (result),
      .format        (tnr_cfg.out.pixel_format),
      .siting_x      (tnr_cfg.out.chroma_loc_h),
      .siting_y      (tnr_cfg.out.chroma_loc_v),
      .tnr_row_addr  (tnr_row_addr),
      .alpha_row_addr(alpha_row_addr),
      .fifo_count    (fifo_count),
      .apron_valid   (apron_seg_valid),
      .apron_ready   (apron_seg_ready),
      .apron_seg     (apron_seg),
      .idle          (writer_idle),
      .tnr_wr        (tnr_wr),
      .alpha_wr      (alpha_wr)
  );

  // Status: no tile held, nothing in flight and no read outstanding
  logic idle_q;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= received_count == walk_done && !intake_busy && !walk_busy && in_flight_q == '0
          && writer_idle && fetch_idle;
    end
  end

  assign status.tnr_idle = idle_q;

endmodule
