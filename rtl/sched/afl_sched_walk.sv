// Tile walk
//
// Steps a 64x32 tile grid anchored at the target's top-left corner in raster
// order over the walk region, which is the sub-frame when sub-frames are on and
// the target otherwise. Tiles of the grid outside the region are never
// visited. Each tile leaves with its box, the tile clipped to the region.
module afl_sched_walk
  import afl_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    // The walk reads only the target and sub-frame fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  afl_desc_t  desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       job_start,
    input  logic       stop,
    output logic       tile_valid,
    input  logic       tile_ready,
    output afl_coord_t tile_x,
    output afl_coord_t tile_y,
    output afl_box_t   tile_box,
    output logic       tile_last
);

  localparam int unsigned CoordW1 = COORD_W + 1;
  localparam logic [CoordW1-1:0] TileWidth = CoordW1'(TILE_W);
  localparam logic [CoordW1-1:0] TileHeight = CoordW1'(TILE_H);

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_ALIGN,
    WALK_ORIGIN,
    WALK_RUN
  } walk_state_e;

  walk_state_e state_q;
  afl_rect16_t region_q;
  afl_rect16_t target;
  logic [CoordW1-1:0] offset_x_q;
  logic [CoordW1-1:0] offset_y_q;
  logic [CoordW1-1:0] row_start_q;
  logic [CoordW1-1:0] row_start_end_q;
  // Tile origins stay below 0x4000, so their carry bit is never read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CoordW1-1:0] x_q;
  logic [CoordW1-1:0] y_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CoordW1-1:0] x_end_q;
  logic [CoordW1-1:0] y_end_q;
  logic row_done;
  logic walk_done;
  logic advance;
  logic out_valid_q;
  afl_coord_t out_x_q;
  afl_coord_t out_y_q;
  afl_box_t out_box_q;
  logic out_last_q;

  assign target = desc.out.target;
  assign row_done = x_end_q >= CoordW1'(region_q.right);
  assign walk_done = row_done && y_end_q >= CoordW1'(region_q.bottom);
  assign advance = !out_valid_q || tile_ready;

  // Walk state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= WALK_IDLE;
    end else if (job_start) begin
      state_q <= WALK_ALIGN;
    end else if (stop) begin
      state_q <= WALK_IDLE;
    end else begin
      case (state_q)
        WALK_IDLE: state_q <= WALK_IDLE;
        WALK_ALIGN: state_q <= WALK_ORIGIN;
        WALK_ORIGIN: state_q <= WALK_RUN;
        WALK_RUN: begin
          if (advance && walk_done) begin
            state_q <= WALK_IDLE;
          end
        end
        default: state_q <= WALK_IDLE;
      endcase
    end
  end

  // Region and first tile
  always_ff @(posedge clk) begin
    case (state_q)
      WALK_IDLE: ;
      WALK_ALIGN: begin
        offset_x_q <= (CoordW1'(region_q.left) - CoordW1'(target.left)) & ~CoordW1'(TILE_W - 1);
        offset_y_q <= (CoordW1'(region_q.top) - CoordW1'(target.top)) & ~CoordW1'(TILE_H - 1);
      end
      WALK_ORIGIN: begin
        row_start_q     <= CoordW1'(target.left) + offset_x_q;
        row_start_end_q <= CoordW1'(target.left) + offset_x_q + TileWidth;
        x_q             <= CoordW1'(target.left) + offset_x_q;
        x_end_q         <= CoordW1'(target.left) + offset_x_q + TileWidth;
        y_q             <= CoordW1'(target.top) + offset_y_q;
        y_end_q         <= CoordW1'(target.top) + offset_y_q + TileHeight;
      end
      WALK_RUN: begin
        if (advance) begin
          if (row_done) begin
            x_q     <= row_start_q;
            x_end_q <= row_start_end_q;
            y_q     <= y_end_q;
            y_end_q <= y_end_q + TileHeight;
          end else begin
            x_q     <= x_end_q;
            x_end_q <= x_end_q + TileWidth;
          end
        end
      end
      default:   ;
    endcase
    if (job_start) begin
      region_q <= desc.out.ctrl.subframe_en ? desc.out.subframe : target;
    end
  end

  // Tile out
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (job_start || stop) begin
      out_valid_q <= 1'b0;
    end else if (advance) begin
      out_valid_q <= state_q == WALK_RUN;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      out_x_q <= COORD_W'(x_q);
      out_y_q <= COORD_W'(y_q);
      out_box_q.x0 <= COORD_W'(x_q) > region_q.left ? COORD_W'(x_q) : region_q.left;
      out_box_q.y0 <= COORD_W'(y_q) > region_q.top ? COORD_W'(y_q) : region_q.top;
      out_box_q.x1 <= x_end_q < CoordW1'(region_q.right) ? COORD_W'(x_end_q) : region_q.right;
      out_box_q.y1 <= y_end_q < CoordW1'(region_q.bottom) ? COORD_W'(y_end_q) : region_q.bottom;
      out_last_q <= walk_done;
    end
  end

  assign tile_valid = out_valid_q;
  assign tile_x = out_x_q;
  assign tile_y = out_y_q;
  assign tile_box = out_box_q;
  assign tile_last = out_last_q;

endmodule
