// Geometry engine internal types
package afl_geom_pkg;
  import afl_pkg::*;
  import afl_src_pkg::*;

  // Walk of one pass, from the setup pipeline to the walker
  typedef struct packed {
    afl_pass_t          pass;
    afl_coord_t         qx_first;
    afl_coord_t         qx_last;
    afl_coord_t         y_last;
    afl_pos_t           pos_x;     // lane 0 of the first quad
    afl_pos_t           pos_y;
    afl_pos_t           quad_dx;   // next quad in the row
    afl_pos_t           quad_dy;
    afl_pos_t           row_dx;    // next row
    afl_pos_t           row_dy;
    afl_pos_t [PPC-1:0] lane_dx;   // lane offsets from lane 0
    afl_pos_t [PPC-1:0] lane_dy;
  } afl_geom_ctx_t;

  // Destination quad and its pass
  typedef struct packed {
    afl_pass_t  pass;
    afl_coord_t x;
    afl_coord_t y;
    logic       pass_end;
  } afl_geom_quad_t;

  // One walked quad with its source position, from the walker to the footprint stages
  typedef struct packed {
    afl_geom_quad_t     quad;
    afl_pos_t           pos_x;
    afl_pos_t           pos_y;
    afl_pos_t [PPC-1:0] lane_dx;
    afl_pos_t [PPC-1:0] lane_dy;
  } afl_geom_item_t;

endpackage
