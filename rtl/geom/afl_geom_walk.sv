// Destination walk of the geometry engine. It steps through the quads of the
// current pass in raster order, one per clock, and keeps the source position
// of lane 0 by adding the quad and row increments. The next pass's context is
// taken in the cycle the current pass's last quad leaves, so passes follow
// each other without a gap.
module afl_geom_walk
  import afl_pkg::*;
  import afl_src_pkg::*;
  import afl_geom_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic          ctx_valid,
    output logic          ctx_ready,
    input  afl_geom_ctx_t ctx,

    output logic           item_valid,
    input  logic           item_ready,
    output afl_geom_item_t item
);

  logic busy_q;
  afl_pass_t pass_q;
  afl_coord_t qx_first_q;
  afl_coord_t qx_last_q;
  afl_coord_t y_last_q;
  afl_pos_t quad_dx_q;
  afl_pos_t quad_dy_q;
  afl_pos_t row_dx_q;
  afl_pos_t row_dy_q;
  afl_pos_t [PPC-1:0] lane_dx_q;
  afl_pos_t [PPC-1:0] lane_dy_q;
  afl_coord_t x_q;
  afl_coord_t y_q;
  afl_pos_t pos_x_q;
  afl_pos_t pos_y_q;
  afl_pos_t row_x_q;
  afl_pos_t row_y_q;

  logic row_end;
  logic pass_end;
  logic advance;
  afl_pos_t next_row_x;
  afl_pos_t next_row_y;

  assign row_end = x_q == qx_last_q;
  assign pass_end = row_end && y_q == y_last_q;
  assign advance = busy_q && item_ready;
  assign ctx_ready = !busy_q || (advance && pass_end);
  assign next_row_x = row_x_q + row_dx_q;
  assign next_row_y = row_y_q + row_dy_q;

  // Pass state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (ctx_ready) begin
      busy_q <= ctx_valid;
    end
  end

  // Walk
  always_ff @(posedge clk) begin
    if (ctx_ready && ctx_valid) begin
      pass_q <= ctx.pass;
      qx_first_q <= ctx.qx_first;
      qx_last_q <= ctx.qx_last;
      y_last_q <= ctx.y_last;
      quad_dx_q <= ctx.quad_dx;
      quad_dy_q <= ctx.quad_dy;
      row_dx_q <= ctx.row_dx;
      row_dy_q <= ctx.row_dy;
      lane_dx_q <= ctx.lane_dx;
      lane_dy_q <= ctx.lane_dy;
      x_q <= ctx.qx_first;
      y_q <= ctx.pass.background ? ctx.pass.tile_box.y0 : ctx.pass.pass_box.y0;
      pos_x_q <= ctx.pos_x;
      pos_y_q <= ctx.pos_y;
      row_x_q <= ctx.pos_x;
      row_y_q <= ctx.pos_y;
    end else if (advance) begin
      if (row_end) begin
        x_q <= qx_first_q;
        y_q <= y_q + 1'b1;
        pos_x_q <= next_row_x;
        pos_y_q <= next_row_y;
        row_x_q <= next_row_x;
        row_y_q <= next_row_y;
      end else begin
        x_q <= x_q + COORD_W'(PPC);
        pos_x_q <= pos_x_q + quad_dx_q;
        pos_y_q <= pos_y_q + quad_dy_q;
      end
    end
  end

  assign item_valid = busy_q;
  assign item.quad.pass = pass_q;
  assign item.quad.x = x_q;
  assign item.quad.y = y_q;
  assign item.quad.pass_end = pass_end;
  assign item.pos_x = pos_x_q;
  assign item.pos_y = pos_y_q;
  assign item.lane_dx = lane_dx_q;
  assign item.lane_dy = lane_dy_q;

endmodule
