// Warp positions (perspective and sparse mesh), not built yet: the mesh read
// client stays idle and warp passes sample at the source origin.
module afl_geom_warp
  import afl_pkg::*;
  import afl_src_pkg::*;
(
           afl_rd_client_if.client           mesh_rd,
    output afl_pos_t               [PPC-1:0] pos_x,
    output afl_pos_t               [PPC-1:0] pos_y
);

  // Mesh reads
  assign mesh_rd.req_valid = 1'b0;
  assign mesh_rd.req_addr = '0;
  assign mesh_rd.req_len = '0;
  assign mesh_rd.req_tag = '0;

  // Positions
  assign pos_x = '0;
  assign pos_y = '0;

endmodule
