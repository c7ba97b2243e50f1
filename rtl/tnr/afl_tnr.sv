// Temporal noise reduction. We open the tiles of the image in raster order
// into three fetch slots, up to three tiles ahead of the walker: opening a
// tile starts its previous-frame, alpha and apron reads. The intake writes
// the tapped quads of a tile into one of two current-frame slots once the
// walk two tiles before it has finished. The walker takes a
// tile once it is complete and its reads have returned, and feeds one
// output quad per clock through the arithmetic to the writer. Settings, job
// controls, read responses and write-client returns are registered where they
// enter, and requests and segments leave through skid buffers.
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
  logic job_active_in;
  logic response_in;
  /* verilator lint_on UNUSEDSIGNAL */

  assign tap_valid = tap_in.valid;
  assign tap_data = tap_in.data;
  assign tap_in.ready = tap_ready;
  assign prev_req_valid = prev_rd.req_valid;
  assign alpha_req_valid = alpha_rd.req_valid;
  assign apron_req_valid = apron_rd.req_valid;
  assign tnr_seg_valid = tnr_wr.seg_valid;
  assign alpha_seg_valid = alpha_wr.seg_valid;
  assign job_active_in = cfg.job_active;
  assign response_in = prev_rd.resp_valid || alpha_rd.resp_valid || apron_rd.resp_valid;

  // Job settings and controls, registered where they enter
  //
  // The job start is delayed with the settings, so the first clock of a job
  // sees the new settings exactly as it did at the port. Nothing but these
  // registers reads the configuration port, which leaves layout's hold repair
  // only port-to-register paths to pad.
  tnr_settings_t settings_q;
  logic start_q;
  logic active_q;

  always_ff @(posedge clk) begin
    settings_q <= '{
        tnr: cfg.cfg.tnr,
        img_width: cfg.cfg.out.img_width,
        img_height: cfg.cfg.out.img_height,
        oetf_en: cfg.cfg.out.ctrl.oetf_en,
        tnr_src: cfg.cfg.out.hub.tnr_src,
        seed: cfg.cfg.out.random_seed
    };
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_q  <= 1'b0;
      active_q <= 1'b0;
    end else begin
      start_q  <= cfg.job_start;
      active_q <= cfg.job_active;
    end
  end

  afl_tnr_cfg_t tnr_cfg;
  afl_coord_t width;
  afl_coord_t height;
  afl_coord_t tile_cols;
  logic clear;

  assign tnr_cfg = settings_q.tnr;
  assign enable  = HAS_TNR && tnr_cfg.ctrl.enable;
  assign clear   = start_q;

  always_ff @(posedge clk) begin
    width <= settings_q.img_width + 1'b1;
    height <= settings_q.img_height + 1'b1;
    tile_cols <= (settings_q.img_width >> TILE_X_BITS) + 1'b1;
  end

  // Read clients
  //
  // Requests leave through a skid buffer and responses are registered, so a
  // ready reaches only the buffer's control and a response bit one register.
  // The fetch side sees the inner interfaces.
  typedef struct packed {
    logic [ADDR_W-1:0]   addr;
    logic [7:0]          len;
    logic [RD_TAG_W-1:0] tag;
  } read_request_t;

  afl_rd_client_if prev_read (.clk(clk));
  afl_rd_client_if alpha_read (.clk(clk));
  afl_rd_client_if apron_read (.clk(clk));

  read_request_t prev_request_in;
  read_request_t prev_request_out;
  read_request_t alpha_request_in;
  read_request_t alpha_request_out;
  read_request_t apron_request_in;
  read_request_t apron_request_out;

  assign prev_request_in = '{
          addr: prev_read.req_addr,
          len: prev_read.req_len,
          tag: prev_read.req_tag
      };
  assign alpha_request_in = '{
          addr: alpha_read.req_addr,
          len: alpha_read.req_len,
          tag: alpha_read.req_tag
      };
  assign apron_request_in = '{
          addr: apron_read.req_addr,
          len: apron_read.req_len,
          tag: apron_read.req_tag
      };

  afl_skid #(
      .WIDTH($bits(read_request_t))
  ) u_prev_request (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (prev_read.req_valid),
      .in_ready (prev_read.req_ready),
      .in_data  (prev_request_in),
      .out_valid(prev_rd.req_valid),
      .out_ready(prev_rd.req_ready),
      .out_data (prev_request_out)
  );

  afl_skid #(
      .WIDTH($bits(read_request_t))
  ) u_alpha_request (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (alpha_read.req_valid),
      .in_ready (alpha_read.req_ready),
      .in_data  (alpha_request_in),
      .out_valid(alpha_rd.req_valid),
      .out_ready(alpha_rd.req_ready),
      .out_data (alpha_request_out)
  );

  afl_skid #(
      .WIDTH($bits(read_request_t))
  ) u_apron_request (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (apron_read.req_valid),
      .in_ready (apron_read.req_ready),
      .in_data  (apron_request_in),
      .out_valid(apron_rd.req_valid),
      .out_ready(apron_rd.req_ready),
      .out_data (apron_request_out)
  );

  assign prev_rd.req_addr  = prev_request_out.addr;
  assign prev_rd.req_len   = prev_request_out.len;
  assign prev_rd.req_tag   = prev_request_out.tag;
  assign alpha_rd.req_addr = alpha_request_out.addr;
  assign alpha_rd.req_len  = alpha_request_out.len;
  assign alpha_rd.req_tag  = alpha_request_out.tag;
  assign apron_rd.req_addr = apron_request_out.addr;
  assign apron_rd.req_len  = apron_request_out.len;
  assign apron_rd.req_tag  = apron_request_out.tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prev_read.resp_valid  <= 1'b0;
      alpha_read.resp_valid <= 1'b0;
      apron_read.resp_valid <= 1'b0;
    end else begin
      prev_read.resp_valid  <= prev_rd.resp_valid;
      alpha_read.resp_valid <= alpha_rd.resp_valid;
      apron_read.resp_valid <= apron_rd.resp_valid;
    end
  end

  always_ff @(posedge clk) begin
    prev_read.resp_data  <= prev_rd.resp_data;
    prev_read.resp_tag   <= prev_rd.resp_tag;
    prev_read.resp_last  <= prev_rd.resp_last;
    prev_read.resp_err   <= prev_rd.resp_err;
    alpha_read.resp_data <= alpha_rd.resp_data;
    alpha_read.resp_tag  <= alpha_rd.resp_tag;
    alpha_read.resp_last <= alpha_rd.resp_last;
    alpha_read.resp_err  <= alpha_rd.resp_err;
    apron_read.resp_data <= apron_rd.resp_data;
    apron_read.resp_tag  <= apron_rd.resp_tag;
    apron_read.resp_last <= apron_rd.resp_last;
    apron_read.resp_err  <= apron_rd.resp_err;
  end

  // Write clients: segments leave through a skid buffer, fences are registered
  afl_wr_client_if tnr_write (.clk(clk));
  afl_wr_client_if alpha_write (.clk(clk));

  afl_skid #(
      .WIDTH($bits(afl_wr_seg_t))
  ) u_tnr_segment (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tnr_write.seg_valid),
      .in_ready (tnr_write.seg_ready),
      .in_data  (tnr_write.seg),
      .out_valid(tnr_wr.seg_valid),
      .out_ready(tnr_wr.seg_ready),
      .out_data (tnr_wr.seg)
  );

  afl_skid #(
      .WIDTH($bits(afl_wr_seg_t))
  ) u_alpha_segment (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (alpha_write.seg_valid),
      .in_ready (alpha_write.seg_ready),
      .in_data  (alpha_write.seg),
      .out_valid(alpha_wr.seg_valid),
      .out_ready(alpha_wr.seg_ready),
      .out_data (alpha_wr.seg)
  );

  // No fence is ever sent on the alpha client
  assign alpha_write.fence_done = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tnr_write.fence_done <= 1'b0;
    end else begin
      tnr_write.fence_done <= tnr_wr.fence_done;
    end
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
  assign open_valid = enable && active_q && !clear && open_y_q < height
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
    end else if (tnr_write.fence_done) begin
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
      .prev_rd        (prev_read),
      .alpha_rd       (alpha_read),
      .apron_rd       (apron_read),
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
      .codes_in(settings_q.oetf_en && settings_q.tnr_src inside {OUTHUB_OETF, OUTHUB_OCSC1}),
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
      .seed          (settings_q.seed),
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
      .tnr_wr        (tnr_write),
      .alpha_wr      (alpha_write)
  );

  // Status: no tile held, nothing in flight, no read outstanding and the
  // edge registers empty
  logic edge_idle;
  logic idle_q;

  assign edge_idle = !prev_rd.req_valid && !alpha_rd.req_valid && !apron_rd.req_valid
      && !prev_read.resp_valid && !alpha_read.resp_valid && !apron_read.resp_valid
      && !tnr_wr.seg_valid && !alpha_wr.seg_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= received_count == walk_done && !intake_busy && !walk_busy && in_flight_q == '0
          && writer_idle && fetch_idle && edge_idle;
    end
  end

  assign status.tnr_idle = idle_q;

endmodule
