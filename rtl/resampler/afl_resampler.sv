// Resampler. Footprints are filtered horizontally per lane, can be kept in the
// strip buffer for the vertical filter, and leave as destination quads with
// the record that the geometry engine built. The pipeline moves as one: every
// stage advances when the output skid buffer has room.
module afl_resampler
  import afl_pkg::*;
  import afl_src_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          afl_cfg_if.unit      cfg,
          afl_stream_if.sink   comp_in,
          afl_stream_if.source quad_out,
          afl_tbl_wr_if.sink   tbl
);

  // Stream ends, also seen by the bound checker
  logic comp_in_valid;
  logic comp_in_ready;
  afl_fp_comp_t comp_in_data;
  logic quad_out_valid;
  logic quad_out_ready;
  afl_src_quad_t quad_out_data;

  assign comp_in_valid  = comp_in.valid;
  assign comp_in_data   = comp_in.data;
  assign comp_in.ready  = comp_in_ready;
  assign quad_out.valid = quad_out_valid;
  assign quad_out.data  = quad_out_data;
  assign quad_out_ready = quad_out.ready;

  logic enable;

  // Component input
  logic item_valid;
  // Single-plane formats leave the plane field unread
  /* verilator lint_off UNUSEDSIGNAL */
  afl_fp_comp_t item;
  /* verilator lint_on UNUSEDSIGNAL */
  // Only the vertical phase is read here, and the record padding never
  /* verilator lint_off UNUSEDSIGNAL */
  afl_src_rec_t item_rec;
  /* verilator lint_on UNUSEDSIGNAL */

  afl_skid #(
      .WIDTH($bits(afl_fp_comp_t))
  ) u_in_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (comp_in_valid),
      .in_ready (comp_in_ready),
      .in_data  (comp_in_data),
      .out_valid(item_valid),
      .out_ready(enable),
      .out_data (item)
  );

  assign item_rec = afl_src_rec_t'(item.rec);

  // Coefficients, the vertical phase of lane 0
  logic [COEF_TAPS-1:0][COEF_W-1:0] coef;
  logic [COEF_TAPS-1:0][COEF_W-1:0] coef_c;
  logic [COEF_TAPS-1:0][COEF_W-1:0] coef_d;

  afl_rsmp_coef u_coef (
      .clk    (clk),
      .tbl    (tbl),
      .rd_en  (enable && item_valid && !item.nofetch),
      .rd_slot(item.slot[$clog2(NUM_SLOTS)-1:0]),
      .rd_row ({1'b1, item_rec.plan.phase_y[0]}),
      .rd_coef(coef)
  );

  // Horizontal filter
  logic valid_b;
  logic nofetch_b;
  // Record padding is never read
  /* verilator lint_off UNUSEDSIGNAL */
  afl_src_rec_t rec_b;
  /* verilator lint_on UNUSEDSIGNAL */
  afl_pixel_t [PPC-1:0] pixel_b;

  // The filters take the low 16 bits, which unpack fills today
  afl_pixel_t [FP_PIXELS-1:0] item_pixel;

  always_comb begin
    for (int index = 0; index < FP_PIXELS; index++) begin
      for (int comp = 0; comp < 4; comp++) begin
        item_pixel[index][comp] = item.pixel[index][comp][COMP_W-1:0];
      end
    end
  end

  afl_rsmp_hfilt u_hfilt (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable     (enable),
      .in_valid   (item_valid),
      .in_nofetch (item.nofetch),
      .in_rec     (item_rec),
      .in_pixel   (item_pixel),
      .out_valid  (valid_b),
      .out_nofetch(nofetch_b),
      .out_rec    (rec_b),
      .out_pixel  (pixel_b)
  );

  // Strip buffer, column of the quad within the tile
  logic [STRIP_ADDR_W-1:0] column_b;
  afl_pixel_t [STRIP_ROWS-1:0][PPC-1:0] strip_c;
  afl_pixel_t [STRIP_ROWS-1:0][PPC-1:0] strip_d;

  assign column_b = STRIP_ADDR_W'(rec_b.dest.quad_x - rec_b.dest.tile_x[COORD_W-1:PPC_W]);

  afl_rsmp_strip u_strip (
      .clk    (clk),
      .wr_en  (enable && valid_b && !nofetch_b && rec_b.plan.strip_write),
      .wr_row (rec_b.plan.strip_row),
      .wr_addr(column_b),
      .wr_data(pixel_b),
      .rd_en  (enable && valid_b && rec_b.plan.strip_read),
      .rd_addr(column_b),
      .rd_data(strip_c)
  );

  // Stages C and D: strip and coefficient reads registered
  logic valid_c;
  logic valid_d;
  logic nofetch_c;
  logic nofetch_d;
  afl_src_dest_t dest_c;
  afl_src_dest_t dest_d;
  logic strip_read_c;
  logic strip_read_d;
  logic [STRIP_ROW_W-1:0] strip_first_c;
  logic [STRIP_ROW_W-1:0] strip_first_d;
  afl_pixel_t [PPC-1:0] pixel_c;
  afl_pixel_t [PPC-1:0] pixel_d;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_c <= 1'b0;
      valid_d <= 1'b0;
    end else if (enable) begin
      valid_c <= valid_b;
      valid_d <= valid_c;
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      nofetch_c <= nofetch_b;
      dest_c <= rec_b.dest;
      strip_read_c <= rec_b.plan.strip_read;
      strip_first_c <= rec_b.plan.strip_first;
      pixel_c <= pixel_b;
      coef_c <= coef;
      nofetch_d <= nofetch_c;
      dest_d <= dest_c;
      strip_read_d <= strip_read_c;
      strip_first_d <= strip_first_c;
      pixel_d <= pixel_c;
      coef_d <= coef_c;
      strip_d <= strip_c;
    end
  end

  // Vertical filter
  logic quad_valid;
  logic quad_ready;
  afl_quad_pix_t quad;

  afl_rsmp_vfilt u_vfilt (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (enable),
      .in_valid      (valid_d),
      .in_nofetch    (nofetch_d),
      .in_dest       (dest_d),
      .in_strip_read (strip_read_d),
      .in_strip_first(strip_first_d),
      .in_pixel      (pixel_d),
      .strip         (strip_d),
      .coef          (coef_d),
      .out_valid     (quad_valid),
      .out           (quad)
  );

  assign enable = !quad_valid || quad_ready;

  afl_src_quad_t quad_wide;

  always_comb begin
    quad_wide.quad = quad.quad;
    for (int lane = 0; lane < PPC; lane++) begin
      quad_wide.pixel[lane] = src_pixel_widen(quad.pixel[lane]);
    end
  end

  // Quad output
  afl_skid #(
      .WIDTH($bits(afl_src_quad_t))
  ) u_out_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (quad_valid),
      .in_ready (quad_ready),
      .in_data  (quad_wide),
      .out_valid(quad_out_valid),
      .out_ready(quad_out_ready),
      .out_data (quad_out_data)
  );

endmodule
