// Source positions of every lane of a walked quad. Scale quads add the lane
// offsets, perspective and affine quads go through afl_geom_persp and mesh
// quads through afl_geom_mesh, and all leave after the same number of
// clocks. The pipeline moves as one and stalls only on its output.
module afl_geom_warp
  import afl_pkg::*;
  import afl_src_pkg::*;
  import afl_geom_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
          afl_cfg_if.unit         cfg,
          afl_rd_client_if.client mesh_rd,

    input  logic           item_valid,
    output logic           item_ready,
    input  afl_geom_item_t item,

    output logic            lanes_valid,
    input  logic            lanes_ready,
    output afl_geom_lanes_t lanes
);

  localparam afl_pos_t Half = afl_pos_t'(32'h8000);

  typedef struct packed {
    afl_geom_quad_t     quad;
    afl_pos_t [PPC-1:0] pos_x;
    afl_pos_t [PPC-1:0] pos_y;
  } scale_t;

  logic [PERSP_LATENCY-1:0] valid_q;
  logic enable;

  assign enable = !valid_q[PERSP_LATENCY-1] || lanes_ready;
  assign item_ready = enable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (enable) begin
      valid_q <= {valid_q[PERSP_LATENCY-2:0], item_valid};
    end
  end

  // Scale positions
  scale_t scale_in;
  scale_t scale_out;

  always_comb begin
    scale_in.quad = item.quad;
    for (int lane = 0; lane < PPC; lane++) begin
      scale_in.pos_x[lane] = item.pos_x + item.lane_dx[lane];
      scale_in.pos_y[lane] = item.pos_y + item.lane_dy[lane];
    end
  end

  afl_geom_delay #(
      .T    (scale_t),
      .DEPTH(PERSP_LATENCY)
  ) u_scale_delay (
      .clk   (clk),
      .enable(enable),
      .in    (scale_in),
      .out   (scale_out)
  );

  // Perspective and affine
  logic signed [PPC-1:0][PROJ_W-1:0] persp_u;
  logic signed [PPC-1:0][PROJ_W-1:0] persp_v;
  logic [PPC-1:0] persp_invalid;

  afl_geom_persp u_persp (
      .clk    (clk),
      .cfg    (cfg),
      .enable (enable),
      .x      (item.quad.x),
      .y      (item.quad.y),
      .slot   (item.quad.pass.slot),
      .pu     (persp_u),
      .pv     (persp_v),
      .invalid(persp_invalid)
  );

  // Mesh reads
  assign mesh_rd.req_valid = 1'b0;
  assign mesh_rd.req_addr  = '0;
  assign mesh_rd.req_len   = '0;
  assign mesh_rd.req_tag   = '0;

  // Output
  afl_geo_mode_e mode;

  assign mode = cfg.cfg.slot[scale_out.quad.pass.slot].ctrl.geo_mode;
  assign lanes_valid = valid_q[PERSP_LATENCY-1];

  always_comb begin
    lanes.quad = scale_out.quad;
    lanes.invalid = '0;
    for (int lane = 0; lane < PPC; lane++) begin
      if (mode == GEO_IPT) begin
        lanes.pos_x[lane]   = afl_pos_t'(persp_u[lane]) - Half;
        lanes.pos_y[lane]   = afl_pos_t'(persp_v[lane]) - Half;
        lanes.invalid[lane] = persp_invalid[lane];
      end else begin
        lanes.pos_x[lane] = scale_out.pos_x[lane];
        lanes.pos_y[lane] = scale_out.pos_y[lane];
      end
    end
  end

endmodule
