// Mesh coordinates of destination offsets. From the slot's region sizes and
// spacings it builds, per item, the region starts and the first point of
// each region, then finds each offset's region, point index and weight. Row
// and column offsets are mapped the same way, each against its own regions.
module afl_geom_mesh_map
  import afl_pkg::*;
  import afl_geom_pkg::*;
#(
    parameter int unsigned COLUMNS = 1,
    parameter int unsigned ROWS = 1
) (
    input logic           clk,
          afl_cfg_if.unit cfg,
    input logic           enable,

    input logic        [ SLOT_W-1:0]            slot,
    input logic signed [COLUMNS-1:0][COORD_W:0] offset_x,
    input logic signed [   ROWS-1:0][COORD_W:0] offset_y,

    output afl_mesh_pos_t [COLUMNS-1:0] column,
    output afl_mesh_pos_t [   ROWS-1:0] row
);

  localparam int unsigned Regions = 4;
  localparam int unsigned SizeW = COORD_W + 1;

  typedef logic [SizeW-1:0] size_t;

  // One axis: widths and spacings in, positions out
  typedef struct packed {
    size_t [Regions-1:0]     size;
    logic [Regions-1:0][2:0] space;
  } axis_cfg_t;

  // Only the mesh fields of the slot are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic axis_cfg_t axis_of(input afl_slot_cfg_t s, input logic vertical);
    axis_cfg_t axis;
    size_t extent;
    logic [1:0] count;
    extent = vertical ? size_t'(s.dst_rect.bottom - s.dst_rect.top) :
        size_t'(s.dst_rect.right - s.dst_rect.left);
    count = s.ldc.non_fixed_patch ? (vertical ? s.mesh.ver_region_num : s.mesh.hor_region_num) :
        2'd0;
    for (int r = 0; r < Regions; r++) begin
      axis.space[r] = vertical ? s.mesh.space[r].ver : s.mesh.space[r].hor;
      if (!s.ldc.non_fixed_patch) begin
        axis.size[r] = r == 0 ? extent : '0;
      end else if (r <= int'(count)) begin
        axis.size[r] = (vertical ? size_t'(s.ldc.region_height[r]) :
            size_t'(s.ldc.region_width[r])) + 1'b1;
      end else begin
        axis.size[r] = '0;
      end
    end
    return axis;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Stage 1: the slot's regions and the offsets, which lie inside the rectangle

  axis_cfg_t [1:0] axis_1;
  size_t [COLUMNS-1:0] offset_x_1;
  size_t [ROWS-1:0] offset_y_1;

  always_ff @(posedge clk) begin
    if (enable) begin
      afl_slot_cfg_t s;
      s = cfg.cfg.slot[slot];
      axis_1[0] <= axis_of(s, 1'b0);
      axis_1[1] <= axis_of(s, 1'b1);
      for (int k = 0; k < COLUMNS; k++) begin
        offset_x_1[k] <= size_t'(offset_x[k]);
      end
      for (int k = 0; k < ROWS; k++) begin
        offset_y_1[k] <= size_t'(offset_y[k]);
      end
    end
  end

  // Stage 2: cells per region, first two region starts
  typedef struct packed {
    size_t [Regions-1:0]     cells;
    size_t [Regions-1:0]     start;
    size_t [Regions-1:0]     first;
    logic [Regions-1:0][2:0] space;
  } table_t;

  table_t [1:0] table_2;
  size_t [1:0] size_2_2;
  size_t [COLUMNS-1:0] offset_x_2;
  size_t [ROWS-1:0] offset_y_2;

  always_ff @(posedge clk) begin
    if (enable) begin
      for (int a = 0; a < 2; a++) begin
        for (int r = 0; r < Regions; r++) begin
          table_2[a].cells[r] <= (axis_1[a].size[r] + size_t'((1 << axis_1[a].space[r]) - 1))
              >> axis_1[a].space[r];
        end
        table_2[a].start[0] <= '0;
        table_2[a].start[1] <= axis_1[a].size[0];
        table_2[a].start[2] <= axis_1[a].size[0] + axis_1[a].size[1];
        table_2[a].start[3] <= '0;
        table_2[a].first <= '0;
        table_2[a].space <= axis_1[a].space;
        size_2_2[a] <= axis_1[a].size[2];
      end
      offset_x_2 <= offset_x_1;
      offset_y_2 <= offset_y_1;
    end
  end

  // Stage 3: last region start, first points of regions 1 and 2
  table_t [1:0] table_3;
  size_t [COLUMNS-1:0] offset_x_3;
  size_t [ROWS-1:0] offset_y_3;

  always_ff @(posedge clk) begin
    if (enable) begin
      for (int a = 0; a < 2; a++) begin
        table_3[a] <= table_2[a];
        table_3[a].start[3] <= table_2[a].start[2] + size_2_2[a];
        table_3[a].first[1] <= table_2[a].cells[0];
        table_3[a].first[2] <= table_2[a].cells[0] + table_2[a].cells[1];
      end
      offset_x_3 <= offset_x_2;
      offset_y_3 <= offset_y_2;
    end
  end

  // Stage 4: first point of region 3, region of each offset
  // Region starts and cell counts only
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [1:0] region_of(input size_t value, input table_t t);
    logic [1:0] region;
    region = '0;
    for (int r = 1; r < Regions; r++) begin
      if (value >= t.start[r] && t.cells[r] != '0) begin
        region = 2'(r);
      end
    end
    return region;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  table_t [1:0] table_4;
  size_t [COLUMNS-1:0] offset_x_4;
  size_t [ROWS-1:0] offset_y_4;
  logic [COLUMNS-1:0][1:0] region_x_4;
  logic [ROWS-1:0][1:0] region_y_4;

  always_ff @(posedge clk) begin
    if (enable) begin
      for (int a = 0; a < 2; a++) begin
        table_4[a] <= table_3[a];
        table_4[a].first[3] <= table_3[a].first[2] + table_3[a].cells[2];
      end
      for (int k = 0; k < COLUMNS; k++) begin
        region_x_4[k] <= region_of(offset_x_3[k], table_3[0]);
      end
      for (int k = 0; k < ROWS; k++) begin
        region_y_4[k] <= region_of(offset_y_3[k], table_3[1]);
      end
      offset_x_4 <= offset_x_3;
      offset_y_4 <= offset_y_3;
    end
  end

  // Stage 5: offset in the region
  typedef struct packed {
    size_t      part;
    size_t      first;
    logic [2:0] space;
  } local_t;

  // Cell counts are spent by now
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic local_t local_of(input size_t value, input logic [1:0] region,
                                      input table_t t);
    local_t l;
    l.part  = value - t.start[region];
    l.first = t.first[region];
    l.space = t.space[region];
    return l;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  local_t [COLUMNS-1:0] local_x_5;
  local_t [ROWS-1:0] local_y_5;

  always_ff @(posedge clk) begin
    if (enable) begin
      for (int k = 0; k < COLUMNS; k++) begin
        local_x_5[k] <= local_of(offset_x_4[k], region_x_4[k], table_4[0]);
      end
      for (int k = 0; k < ROWS; k++) begin
        local_y_5[k] <= local_of(offset_y_4[k], region_y_4[k], table_4[1]);
      end
    end
  end

  // Stage 6: point index and weight
  function automatic afl_mesh_pos_t position(input local_t l);
    afl_mesh_pos_t p;
    p.index  = afl_mesh_index_t'(l.first + (l.part >> l.space));
    p.weight = MESH_WEIGHT_W'(l.part & size_t'((1 << l.space) - 1));
    p.space  = l.space;
    return p;
  endfunction

  always_ff @(posedge clk) begin
    if (enable) begin
      for (int k = 0; k < COLUMNS; k++) begin
        column[k] <= position(local_x_5[k]);
      end
      for (int k = 0; k < ROWS; k++) begin
        row[k] <= position(local_y_5[k]);
      end
    end
  end

endmodule
