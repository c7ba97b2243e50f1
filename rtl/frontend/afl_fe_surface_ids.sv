// Surface ids of the pending job's planes
//
// Every plane gets the index of the lowest-numbered plane with the same base,
// pitch, bytes per pixel, line shape and padded size, so two planes share an
// id exactly when all of these are equal. One plane is compared against all
// 24 keys per cycle, and the match vector is encoded in the next stage.
module afl_fe_surface_ids
  import afl_pkg::*;
  import afl_fe_pkg::*;
(
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    // Only plane addresses, pitches, pads, formats and shapes are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  afl_desc_t                                             desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                  start,
    output logic                                                  done,
    output logic      [DESC_SLOTS-1:0][PLANES-1:0][SURF_ID_W-1:0] ids
);

  localparam int unsigned PlaneW = $clog2(PLANE_COUNT);

  typedef struct packed {
    logic [ADDR_W-1:0]  base;
    logic [31:0]        pitch;
    logic [1:0]         bytes_log2;
    logic [2:0]         shape;
    logic [COORD_W-1:0] width;
    logic [COORD_W-1:0] height;
  } key_t;

  key_t key_q[PLANE_COUNT];
  logic running_q;
  logic [PlaneW-1:0] plane_q;
  logic select_valid_q;
  logic [PlaneW-1:0] select_plane_q;
  key_t select_key_q;
  logic match_valid_q;
  logic [PlaneW-1:0] match_plane_q;
  logic [PLANE_COUNT-1:0] match_q;
  logic [SURF_ID_W-1:0] lowest_match;
  logic [DESC_SLOTS-1:0][PLANES-1:0][SURF_ID_W-1:0] ids_q;
  logic done_q;

  // Plane keys
  always_ff @(posedge clk) begin
    for (int unsigned s = 0; s < DESC_SLOTS; s++) begin
      // Only the bytes per pixel and plane count of the format are used
      /* verilator lint_off UNUSEDSIGNAL */
      afl_fe_format_t info;
      /* verilator lint_on UNUSEDSIGNAL */
      info = format_info(desc.slot[s].fmt.pixel_format);
      for (int unsigned p = 0; p < PLANES; p++) begin
        key_q[PLANES*s+p] <= '{
            base: ADDR_W'(desc.slot[s].plane_addr[p]),
            pitch: desc.slot[s].plane_pitch[p],
            bytes_log2: p == 0 ? info.luma_bytes_log2 : info.chroma_bytes_log2,
            shape: desc.slot[s].fmt.line_shape,
            width: p == 0 ? desc.slot[s].luma_wpad : desc.slot[s].chroma_wpad,
            height: p == 0 ? desc.slot[s].luma_hpad : desc.slot[s].chroma_hpad
        };
      end
    end
  end

  // Plane sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q      <= 1'b0;
      plane_q        <= '0;
      select_valid_q <= 1'b0;
      match_valid_q  <= 1'b0;
      done_q         <= 1'b0;
    end else begin
      if (start) begin
        running_q <= 1'b1;
        plane_q   <= '0;
      end else if (running_q) begin
        running_q <= plane_q != PlaneW'(PLANE_COUNT - 1);
        plane_q   <= plane_q + 1'b1;
      end
      select_valid_q <= running_q && !start;
      match_valid_q  <= select_valid_q;
      done_q         <= match_valid_q && match_plane_q == PlaneW'(PLANE_COUNT - 1);
    end
  end

  // Select, compare, encode
  always_ff @(posedge clk) begin
    select_plane_q <= plane_q;
    for (int unsigned q = 0; q < PLANE_COUNT; q++) begin
      if (plane_q == PlaneW'(q)) begin
        select_key_q <= key_q[q];
      end
    end
    match_plane_q <= select_plane_q;
    for (int unsigned q = 0; q < PLANE_COUNT; q++) begin
      match_q[q] <= key_q[q] == select_key_q;
    end
  end

  always_comb begin
    lowest_match = '0;
    for (int unsigned k = 0; k < PLANE_COUNT; k++) begin
      if (match_q[(PLANE_COUNT-1-k)]) begin
        lowest_match = SURF_ID_W'((PLANE_COUNT - 1 - k));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned s = 0; s < DESC_SLOTS; s++) begin
      for (int unsigned p = 0; p < PLANES; p++) begin
        if (match_valid_q && match_plane_q == PlaneW'(PLANES * s + p)) begin
          ids_q[s][p] <= lowest_match;
        end
      end
    end
  end

  assign done = done_q;
  assign ids  = ids_q;

endmodule
