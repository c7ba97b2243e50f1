// Warp positions of afl_geom against the specification's integer steps and
// its formula in double precision, and the mesh warp rate
module tb_afl_geom_warp;
  import afl_pkg::*;
  import afl_src_pkg::*;
  import afl_geom_pkg::*;

  localparam int unsigned Width = 4096;
  localparam int unsigned Height = 2160;
  localparam int unsigned RowStride = 9;
  localparam longint MeshBase = 64'h10_0000;
  localparam real Target = 1.0 / 64.0;
  localparam int unsigned TimeoutCycles = 60_000_000;

  logic clk;
  logic rst_n;

  afl_cfg_if cfg (.clk(clk));
  afl_stream_if #(.T(afl_pass_t)) pass_s (.clk(clk));
  afl_stream_if #(.T(afl_fp_req_t)) req_s (.clk(clk));
  afl_stream_if #(.T(afl_strip_item_t)) item_s (.clk(clk));
  afl_rd_client_if mesh (.clk(clk));

  afl_geom u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .pass_in   (pass_s),
      .fp_req_out(req_s),
      .strip_out (item_s),
      .mesh_rd   (mesh)
  );

  // Warp passes send one marker item each
  assign item_s.ready = 1'b1;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int cycle;
  int errors;
  int latency;

  always @(posedge clk) cycle++;

  initial begin
    repeat (TimeoutCycles) @(posedge clk);
    $fatal(1, "tb_afl_geom_warp: watchdog expired");
  end

  // -------------------------------------------------------------------------
  // Mesh: point values are a function of (i, j), so no mesh is stored
  // -------------------------------------------------------------------------
  real mesh_k1;
  real mesh_k2;
  int unsigned mesh_pitch;
  int unsigned mesh_columns;
  int unsigned mesh_rows;
  int unsigned region_start_x[5];
  int unsigned region_start_y[5];
  int unsigned region_first_x[5];
  int unsigned region_first_y[5];
  int unsigned region_space_x[4];
  int unsigned region_space_y[4];
  int unsigned regions_x;
  int unsigned regions_y;

  // Destination offset of a point column or row
  function automatic real point_offset(input int unsigned index, input bit vertical);
    int unsigned count = vertical ? regions_y : regions_x;
    for (int r = int'(count) - 1; r >= 0; r--) begin
      int unsigned first = vertical ? region_first_y[r] : region_first_x[r];
      if (index >= first) begin
        int unsigned start = vertical ? region_start_y[r] : region_start_x[r];
        int unsigned space = vertical ? region_space_y[r] : region_space_x[r];
        return real'(start) + real'((index - first) << space);
      end
    end
    return 0.0;
  endfunction

  // Lens-like radial distortion about the frame center, quantized to S17.14
  function automatic logic [63:0] point(input int unsigned i, input int unsigned j);
    real x;
    real y;
    real cx;
    real cy;
    real r2;
    real scale;
    real norm;
    longint qx;
    longint qy;
    if (i >= mesh_columns || j >= mesh_rows) return 64'hDEAD_BEEF_DEAD_BEEF;
    cx = Width / 2.0;
    cy = Height / 2.0;
    norm = cx * cx + cy * cy;
    x = point_offset(i, 1'b0) + 0.5 - cx;
    y = point_offset(j, 1'b1) + 0.5 - cy;
    r2 = (x * x + y * y) / norm;
    scale = 1.0 + mesh_k1 * r2 + mesh_k2 * r2 * r2;
    qx = longint'((cx + x * scale) * 16384.0);
    qy = longint'((cy + y * scale) * 16384.0);
    return {32'(qy), 32'(qx)};
  endfunction

  // Memory model of the mesh client: requests in order, data after the latency
  typedef struct {
    longint addr;
    int beats;
    int tag;
    int due;
  } read_t;

  read_t reads[$];
  int beat;

  initial begin
    mesh.req_ready = 1'b1;
    mesh.resp_valid = 1'b0;
    mesh.resp_data = '0;
    mesh.resp_tag = '0;
    mesh.resp_last = 1'b0;
    mesh.resp_err = 1'b0;
    beat = 0;
  end

  always @(posedge clk) begin
    if (mesh.req_valid && mesh.req_ready) begin
      read_t r;
      r.addr  = longint'(mesh.req_addr);
      r.beats = int'(mesh.req_len) + 1;
      r.tag   = int'(mesh.req_tag);
      r.due   = cycle + latency;
      if (r.addr[4:0] != 0 || (r.addr % 4096) + 32 * r.beats > 4096 || r.beats > 8) begin
        errors++;
        $error("mesh read at %h of %0d beats breaks the burst rules", r.addr, r.beats);
      end
      reads.push_back(r);
    end
  end

  always @(negedge clk) begin
    mesh.resp_valid = 1'b0;
    mesh.resp_last  = 1'b0;
    if (reads.size() > 0 && reads[0].due <= cycle) begin
      longint addr;
      addr = reads[0].addr + 32 * beat;
      for (int k = 0; k < AXI_DW / 64; k++) begin
        longint index;
        index = (addr - MeshBase) / 8 + k;
        mesh.resp_data[64*k+:64] = point(int'(index % mesh_pitch), int'(index / mesh_pitch));
      end
      mesh.resp_valid = 1'b1;
      mesh.resp_tag   = RD_TAG_W'(reads[0].tag);
      mesh.resp_last  = beat == reads[0].beats - 1;
      beat++;
      if (mesh.resp_last) begin
        beat = 0;
        void'(reads.pop_front());
      end
    end
  end

  // -------------------------------------------------------------------------
  // Specification models
  // -------------------------------------------------------------------------
  function automatic longint sat33(input longint value);
    if (value > (longint'(1) << 32) - 1) return (longint'(1) << 32) - 1;
    if (value < -(longint'(1) << 32)) return -(longint'(1) << 32);
    return value;
  endfunction

  // floor(value 2^shift), saturated, for any shift
  function automatic longint scale_sat(input longint value, input int shift);
    if (shift <= 0) return sat33(value >>> (-shift));
    if (value > ((longint'(1) << 32) - 1) >>> shift) return (longint'(1) << 32) - 1;
    if (value < -((longint'(1) << 32) >>> shift)) return -(longint'(1) << 32);
    return value <<< shift;
  endfunction

  function automatic longint m(input afl_slot_cfg_t s, input int k);
    return longint'($signed(s.persp[k]));
  endfunction

  // Pu, Pv and validity of a destination pixel
  task automatic spec_persp(input afl_slot_cfg_t s, input int x, input int y, output longint pu,
                            output longint pv, output bit valid);
    longint xh;
    longint yh;
    longint u;
    longint v;
    longint w;
    longint mant;
    longint r0;
    longint d;
    longint r1;
    int e;
    int k;
    xh = 2 * (longint'(x) - longint'(s.dst_rect.left)) + 1;
    yh = 2 * (longint'(y) - longint'(s.dst_rect.top)) + 1;
    u = m(s, 0) * xh + m(s, 1) * yh + (m(s, 2) <<< 11);
    v = m(s, 3) * xh + m(s, 4) * yh + (m(s, 5) <<< 11);
    w = m(s, 6) * xh + m(s, 7) * yh + (m(s, 8) <<< 3);
    valid = 1'b1;
    pu = 0;
    pv = 0;
    if (!s.ctrl.ipt_mode) begin
      pu = sat33(u >>> 9);
      pv = sat33(v >>> 9);
      return;
    end
    if (w <= 0) begin
      valid = 1'b0;
      return;
    end
    e = 0;
    for (int b = 0; b < 48; b++) if (w[b]) e = b;
    mant = e >= 23 ? w >> (e - 23) : w << (23 - e);
    k = int'(mant >> 14) - 512;
    r0 = (2 * (longint'(1) << 23) + (1025 + 2 * k)) / (2 * (1025 + 2 * k));
    d = (longint'(1) << 36) - mant * r0;
    r1 = (r0 << 11) + ((r0 * d) >>> 25);
    pu = (scale_sat(u, 22 - e) * r1) >>> 24;
    pv = (scale_sat(v, 22 - e) * r1) >>> 24;
  endtask

  // Point column (or row) and weight of a destination offset
  task automatic mesh_axis(input int offset, input bit vertical, output int index,
                           output int weight, output int space);
    int unsigned count = vertical ? regions_y : regions_x;
    int r;
    r = 0;
    for (int q = 1; q < int'(count); q++) begin
      if (offset >= int'(vertical ? region_start_y[q] : region_start_x[q])) r = q;
    end
    space = int'(vertical ? region_space_y[r] : region_space_x[r]);
    offset -= int'(vertical ? region_start_y[r] : region_start_x[r]);
    index  = int'(vertical ? region_first_y[r] : region_first_x[r]) + (offset >> space);
    weight = offset & ((1 << space) - 1);
  endtask

  task automatic spec_mesh(input afl_slot_cfg_t s, input int x, input int y, output longint pu,
                           output longint pv, output real ru, output real rv);
    int i;
    int j;
    int a;
    int b;
    int sx;
    int ty;
    logic [63:0] p[2][2];
    mesh_axis(x - int'(s.dst_rect.left), 1'b0, i, a, sx);
    mesh_axis(y - int'(s.dst_rect.top), 1'b1, j, b, ty);
    p[0][0] = point(i, j);
    p[1][0] = point(i + 1, j);
    p[0][1] = point(i, j + 1);
    p[1][1] = point(i + 1, j + 1);
    for (int axis = 0; axis < 2; axis++) begin
      longint c[2][2];
      longint q;
      real rq;
      for (int di = 0; di < 2; di++)
      for (int dj = 0; dj < 2; dj++) c[di][dj] = longint'($signed(p[di][dj][32*axis+:32]));
      q = (c[0][0] * ((1 << sx) - a) + c[1][0] * a) * ((1 << ty) - b) +
          (c[0][1] * ((1 << sx) - a) + c[1][1] * a) * b;
      rq = (real'(c[0][0]) * (1.0 - real'(a) / (2.0 ** sx)) + real'(c[1][0]) * real'(a) /
            (2.0 ** sx)) * (1.0 - real'(b) / (2.0 ** ty)) + (real'(c[0][1]) *
            (1.0 - real'(a) / (2.0 ** sx)) + real'(c[1][1]) * real'(a) / (2.0 ** sx)) * real'(b) /
            (2.0 ** ty);
      if (axis == 0) begin
        pu = scale_sat(q, 2 - sx - ty);
        ru = rq / 16384.0 - 0.5;
      end else begin
        pv = scale_sat(q, 2 - sx - ty);
        rv = rq / 16384.0 - 0.5;
      end
    end
  endtask

  // -------------------------------------------------------------------------
  // Observation at the warp stage's output
  // -------------------------------------------------------------------------
  afl_slot_cfg_t slot_cfg;
  longint checked;
  longint inside_target;
  longint invalid_lanes;
  longint far_lanes;
  real worst;
  bit mesh_mode;

  always @(posedge clk) begin
    if (rst_n && u_dut.lanes_valid && u_dut.lanes_ready) begin
      afl_geom_lanes_t l;
      l = u_dut.lanes;
      for (int lane = 0; lane < PPC; lane++) begin
        int x;
        int y;
        longint pu;
        longint pv;
        real ru;
        real rv;
        bit valid;
        real error;
        x = int'(l.quad.x) + lane;
        y = int'(l.quad.y);
        if (l.quad.pass.background || x < int'(l.quad.pass.pass_box.x0)
            || x >= int'(l.quad.pass.pass_box.x1)) begin
          continue;
        end
        valid = 1'b1;
        if (mesh_mode) begin
          spec_mesh(slot_cfg, x, y, pu, pv, ru, rv);
        end else begin
          real xr;
          real yr;
          real w;
          spec_persp(slot_cfg, x, y, pu, pv, valid);
          xr = real'(x - int'(slot_cfg.dst_rect.left)) + 0.5;
          yr = real'(y - int'(slot_cfg.dst_rect.top)) + 0.5;
          w = slot_cfg.ctrl.ipt_mode ? real'(m(slot_cfg, 6)) / 2.0 ** 30 * xr +
              real'(m(slot_cfg, 7)) / 2.0 ** 30 * yr + real'(m(slot_cfg, 8)) / 2.0 ** 28 : 1.0;
          ru = (real'(m(slot_cfg, 0)) / 2.0 ** 24 * xr + real'(m(slot_cfg, 1)) / 2.0 ** 24 * yr +
                real'(m(slot_cfg, 2)) / 2.0 ** 14) / w - 0.5;
          rv = (real'(m(slot_cfg, 3)) / 2.0 ** 24 * xr + real'(m(slot_cfg, 4)) / 2.0 ** 24 * yr +
                real'(m(slot_cfg, 5)) / 2.0 ** 14) / w - 0.5;
        end
        if (l.invalid[lane] != !valid ||
            (valid && (longint'(l.pos_x[lane]) != pu - 32768 ||
                       longint'(l.pos_y[lane]) != pv - 32768))) begin
          errors++;
          if (errors < 10) begin
            $error("pixel (%0d, %0d): got %0d %0d invalid %0d, want %0d %0d invalid %0d", x, y,
                   l.pos_x[lane], l.pos_y[lane], l.invalid[lane], pu - 32768, pv - 32768, !valid);
          end
        end
        if (!valid) begin
          invalid_lanes++;
          continue;
        end
        // Positions past the saturation range are outside every source
        if (ru >= 16384.0 || ru <= -16384.0 || rv >= 16384.0 || rv <= -16384.0) begin
          far_lanes++;
          continue;
        end
        error = real'(l.pos_x[lane]) / 65536.0 - ru;
        if (error < 0) error = -error;
        if (real'(l.pos_y[lane]) / 65536.0 - rv > error)
          error = real'(l.pos_y[lane]) / 65536.0 - rv;
        if (rv - real'(l.pos_y[lane]) / 65536.0 > error)
          error = rv - real'(l.pos_y[lane]) / 65536.0;
        checked++;
        if (error <= Target) inside_target++;
        if (error > worst) worst = error;
      end
    end
  end

  // Requests: every lane's 4x4 block and phases where "Warp footprints" puts
  // them, and once per quad its fill lanes. The point (sx, sy) is Pu and Pv
  // less half a pixel, so a lane is inside when Pu and Pv lie in the rectangle.
  longint requests;
  longint quads;
  longint filled;
  bit edge_map;
  bit edge_filled[longint];

  always @(posedge clk) begin
    if (rst_n && req_s.valid && req_s.ready) begin
      afl_src_rec_t rec;
      afl_quad_t quad;
      rec  = afl_src_rec_t'(req_s.data.rec);
      quad = dest_unpack(rec.dest);
      requests++;
      if (rec.plan.part_last) begin
        quads++;
        for (int lane = 0; lane < PPC; lane++) begin
          longint pu;
          longint pv;
          real ru;
          real rv;
          bit valid;
          bit outside;
          int x;
          longint key;
          if (!quad.lanes[lane]) continue;
          x = int'(quad.x) + lane;
          valid = 1'b1;
          if (mesh_mode) begin
            spec_mesh(slot_cfg, x, int'(quad.y), pu, pv, ru, rv);
          end else begin
            spec_persp(slot_cfg, x, int'(quad.y), pu, pv, valid);
          end
          outside = pu < longint'(slot_cfg.src_rect.left) || pu >= longint'(slot_cfg.src_rect.right)
              || pv < longint'(slot_cfg.src_rect.top) || pv >= longint'(slot_cfg.src_rect.bottom);
          if (quad.fill[lane]) filled++;
          key = (longint'(quad.y) << 16) + longint'(x);
          if (edge_map && quad.fill[lane]) edge_filled[key] = 1'b1;
          if (quad.fill[lane] != (!valid || (slot_cfg.ctrl.src_mask_fill && outside))) begin
            errors++;
            if (errors < 10) begin
              $error("pixel (%0d, %0d): fill %0d with Pu %0d Pv %0d valid %0d", x, quad.y,
                     quad.fill[lane], pu, pv, valid);
            end
          end
        end
      end
      for (int lane = 0; lane < PPC; lane++) begin
        if (rec.plan.part_lanes[lane]) begin
          longint pu;
          longint pv;
          real ru;
          real rv;
          bit valid;
          longint tap[2];
          longint phase[2];
          int x;
          x = int'(quad.x) + lane;
          if (mesh_mode) begin
            spec_mesh(slot_cfg, x, int'(quad.y), pu, pv, ru, rv);
          end else begin
            spec_persp(slot_cfg, x, int'(quad.y), pu, pv, valid);
          end
          for (int axis = 0; axis < 2; axis++) begin
            longint r;
            longint low;
            longint high;
            r = (axis == 0 ? pu : pv) - 32768 + 1024;
            low = axis == 0 ? longint'(slot_cfg.src_rect.left[31:16]) :
                longint'(slot_cfg.src_rect.top[31:16]);
            high = axis == 0 ? (longint'(slot_cfg.src_rect.right) + 65535) >> 16 :
                (longint'(slot_cfg.src_rect.bottom) + 65535) >> 16;
            tap[axis] = (r >>> 16) - 1;
            tap[axis] = tap[axis] < low - 3 ? low - 3 : (tap[axis] > high - 1 ? high - 1 : tap[axis]);
            phase[axis] = (r >> 11) & 31;
          end
          if (longint'(req_s.data.x) + longint'(rec.plan.col[lane]) != tap[0]
              || longint'(req_s.data.y) + longint'(rec.plan.row[lane]) != tap[1]
              || longint'(rec.plan.phase_x[lane]) != phase[0]
              || longint'(rec.plan.phase_y[lane]) != phase[1] || !rec.plan.warp) begin
            errors++;
            if (errors < 10) begin
              $error(
                  "request for (%0d, %0d) lane %0d: taps %0d %0d phases %0d %0d, want %0d %0d %0d %0d",
                  x, quad.y, lane, longint'(req_s.data.x) + longint'(rec.plan.col[lane]),
                  longint'(req_s.data.y) + longint'(rec.plan.row[lane]), rec.plan.phase_x[lane],
                  rec.plan.phase_y[lane], tap[0], tap[1], phase[0], phase[1]);
            end
          end
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Jobs
  // -------------------------------------------------------------------------
  function automatic logic [31:0] fixed(input real value, input int frac);
    return 32'(longint'(value * (2.0 ** frac) + (value < 0 ? -0.5 : 0.5)));
  endfunction

  // Homography rows (u, v, w) of (X, Y, 1), normalized so that w is 1 at the origin
  task automatic set_matrix(inout afl_slot_cfg_t s, input real h[3][3]);
    real n;
    n = h[2][2];
    s.persp[0] = fixed(h[0][0] / n, 24);
    s.persp[1] = fixed(h[0][1] / n, 24);
    s.persp[2] = fixed(h[0][2] / n, 14);
    s.persp[3] = fixed(h[1][0] / n, 24);
    s.persp[4] = fixed(h[1][1] / n, 24);
    s.persp[5] = fixed(h[1][2] / n, 14);
    s.persp[6] = fixed(h[2][0] / n, 30);
    s.persp[7] = fixed(h[2][1] / n, 30);
    s.persp[8] = fixed(h[2][2] / n, 28);
  endtask

  // K R K^-1 for a head rotation (yaw, pitch, roll) and focal length f
  task automatic head_pose(output real h[3][3], input real yaw, input real pitch, input real roll,
                           input real f);
    real r [3][3];
    real k [3][3];
    real ki[3][3];
    real t [3][3];
    real cy = $cos(yaw), sy = $sin(yaw), cp = $cos(pitch), sp = $sin(pitch);
    real cr = $cos(roll), sr = $sin(roll);
    real ry[3][3] = '{'{cy, 0, sy}, '{0, 1, 0}, '{-sy, 0, cy}};
    real rx[3][3] = '{'{1, 0, 0}, '{0, cp, -sp}, '{0, sp, cp}};
    real rz[3][3] = '{'{cr, -sr, 0}, '{sr, cr, 0}, '{0, 0, 1}};
    k = '{'{f, 0, Width / 2.0}, '{0, f, Height / 2.0}, '{0, 0, 1}};
    ki = '{'{1 / f, 0, -real'(Width) / 2.0 / f}, '{0, 1 / f, -real'(Height) / 2.0 / f}, '{0, 0, 1}};
    mat_mul(ry, rx, t);
    mat_mul(t, rz, r);
    mat_mul(k, r, t);
    mat_mul(t, ki, h);
  endtask

  task automatic mat_mul(input real a[3][3], input real b[3][3], output real c[3][3]);
    for (int i = 0; i < 3; i++)
      for (int j = 0; j < 3; j++) begin
        c[i][j] = 0;
        for (int k = 0; k < 3; k++) c[i][j] += a[i][k] * b[k][j];
      end
  endtask

  task automatic rotation(output real h[3][3], input real angle, input real scale);
    real c = $cos(angle) * scale, s = $sin(angle) * scale;
    h = '{
        '{c, -s, Width / 2.0 - c * Width / 2.0 + s * Height / 2.0},
        '{s, c, Height / 2.0 - s * Width / 2.0 - c * Height / 2.0},
        '{0, 0, 1}
    };
  endtask

  function automatic afl_slot_cfg_t base_slot(input afl_geo_mode_e mode);
    afl_slot_cfg_t s;
    s = '0;
    s.ctrl.enable = 1'b1;
    s.ctrl.geo_mode = mode;
    s.dst_rect = '{left: 16'd0, top: 16'd0, right: 16'(Width), bottom: 16'(Height)};
    s.src_rect = '{left: 32'd0, top: 32'd0, right: 32'(Width) << 16, bottom: 32'(Height) << 16};
    s.sclr.length_x = FILTER_5TAP;
    s.sclr.length_y = FILTER_5TAP;
    return s;
  endfunction

  // Mesh regions of one axis, as the specification derives them
  task automatic set_regions(inout afl_slot_cfg_t s, input bit vertical, input int sizes[],
                             input int spaces[]);
    int unsigned start = 0;
    int unsigned first = 0;
    for (int r = 0; r < sizes.size(); r++) begin
      if (vertical) begin
        s.ldc.region_height[r] = 16'(sizes[r] - 1);
        s.mesh.space[r].ver = 3'(spaces[r]);
        region_start_y[r] = start;
        region_first_y[r] = first;
        region_space_y[r] = spaces[r];
      end else begin
        s.ldc.region_width[r] = 16'(sizes[r] - 1);
        s.mesh.space[r].hor = 3'(spaces[r]);
        region_start_x[r] = start;
        region_first_x[r] = first;
        region_space_x[r] = spaces[r];
      end
      start += sizes[r];
      first += (sizes[r] + (1 << spaces[r]) - 1) >> spaces[r];
    end
    if (vertical) begin
      s.mesh.ver_region_num = 2'(sizes.size() - 1);
      regions_y = sizes.size();
      mesh_rows = first + 1;
    end else begin
      s.mesh.hor_region_num = 2'(sizes.size() - 1);
      regions_x = sizes.size();
      mesh_columns = first + 1;
    end
  endtask

  task automatic set_mesh(inout afl_slot_cfg_t s, input real k1, input real k2, input int columns[],
                          input int column_spaces[], input int rows[], input int row_spaces[]);
    mesh_k1 = k1;
    mesh_k2 = k2;
    s.ldc.non_fixed_patch = 1'b1;
    set_regions(s, 1'b0, columns, column_spaces);
    set_regions(s, 1'b1, rows, row_spaces);
    mesh_pitch = (mesh_columns + 3) & ~3;
    s.ldc.map_pitch = 14'(mesh_pitch);
    s.mesh_addr = MeshBase;
  endtask

  task automatic load(input afl_slot_cfg_t s, input bit mesh_on);
    afl_desc_t desc;
    desc = afl_desc_t'(0);
    desc.slot[0] = s;
    cfg.cfg = desc;
    slot_cfg = s;
    mesh_mode = mesh_on;
    checked = 0;
    inside_target = 0;
    invalid_lanes = 0;
    far_lanes = 0;
    requests = 0;
    quads = 0;
    filled = 0;
    worst = 0.0;
  endtask

  function automatic afl_pass_t make_pass(input int tx, input int ty, input int y0, input int y1,
                                          input bit last);
    afl_pass_t p;
    p = '0;
    p.tile_x = 16'(tx);
    p.tile_y = 16'(ty);
    p.tile_box = '{x0: 16'(tx), y0: 16'(ty), x1: 16'(tx + TILE_W), y1: 16'(ty + TILE_H)};
    p.pass_box = '{x0: 16'(tx), y0: 16'(y0), x1: 16'(tx + TILE_W), y1: 16'(y1)};
    p.first = 1'b1;
    p.last = 1'b1;
    p.job_last = last;
    return p;
  endfunction

  task automatic send(input afl_pass_t p);
    pass_s.valid <= 1'b1;
    pass_s.data  <= p;
    @(posedge clk);
    while (!pass_s.ready) @(posedge clk);
    pass_s.valid <= 1'b0;
  endtask

  // Sampled rows of the whole destination, one pass per tile and row
  task automatic run_rows(input string mode, input string name, input bit measure = 1'b1);
    real percent;
    for (int y = 0; y < int'(Height); y += int'(RowStride)) begin
      for (int tx = 0; tx < int'(Width); tx += TILE_W) begin
        send(make_pass(tx, y - y % TILE_H, y, y + 1, 1'b0));
      end
    end
    repeat (200) @(posedge clk);
    while (reads.size() != 0 || u_dut.lanes_valid || u_dut.req_valid) @(posedge clk);
    repeat (100) @(posedge clk);
    percent = checked == 0 ? 0.0 : 100.0 * real'(inside_target) / real'(checked);
    $display(
        "%s %s: %0d pixels, %0.3f%% within 1/64, worst %0.6f, %0d invalid, %0d far out, %0d filled, %0.3f requests per quad",
        mode, name, checked, percent, worst, invalid_lanes, far_lanes, filled,
        real'(requests) / real'(quads));
    if (measure) begin
      if (percent < 99.9) begin
        errors++;
        $error("%s %s misses the geometry target", mode, name);
      end
      mode_checked[mode] += checked;
      mode_within[mode] += inside_target;
    end else if (invalid_lanes == 0 || far_lanes == 0) begin
      errors++;
      $error("%s %s: no invalid or far-out pixels", mode, name);
    end
  endtask

  longint mode_checked[string];
  longint mode_within [string];

  // An affine warp that moves the source by (shift - 1/2, shift - 1/2), so
  // Pu = x + shift and Pv = y + shift, over the rectangle 8..40 x 4..20. The
  // filled pixels are worked out by hand: a shift of 0 puts Pu exactly on
  // the edges, and -2^-14 just below them.
  task automatic run_edges(input string name, input int shift, input int left, input int right,
                           input int top, input int bottom);
    afl_slot_cfg_t s;
    int wrong;
    s = base_slot(GEO_IPT);
    s.ctrl.src_mask_fill = 1'b1;
    s.src_rect = '{
        left: 32'd8 << 16,
        top: 32'd4 << 16,
        right: 32'd40 << 16,
        bottom: 32'd20 << 16
    };
    s.persp[0] = 32'h0100_0000;
    s.persp[4] = 32'h0100_0000;
    s.persp[2] = 32'(-8192 + shift);
    s.persp[5] = 32'(-8192 + shift);
    s.persp[8] = 32'h1000_0000;
    load(s, 1'b0);
    edge_filled.delete();
    edge_map = 1'b1;
    send(make_pass(0, 0, 0, TILE_H, 1'b0));
    repeat (200) @(posedge clk);
    while (u_dut.lanes_valid || u_dut.req_valid) @(posedge clk);
    repeat (50) @(posedge clk);
    edge_map = 1'b0;
    wrong = 0;
    for (int y = 0; y < TILE_H; y++) begin
      for (int x = 0; x < TILE_W; x++) begin
        bit want;
        want = x < left || x >= right || y < top || y >= bottom;
        if (edge_filled.exists((longint'(y) << 16) + longint'(x)) != want) begin
          wrong++;
          if (wrong <= 4)
            $error("edges %s: pixel (%0d, %0d) should be filled %0d", name, x, y, want);
        end
      end
    end
    errors += wrong;
    $display("edges %s: %0d pixels filled, %0d wrong, %0d quads", name, filled, wrong, quads);
  endtask

  // Full tiles of a 512x256 destination: rate and waits at pass starts
  task automatic run_rate(input int spacing);
    int start;
    int passes;
    int waits;
    int columns[] = '{512};
    int rows[] = '{256};
    int spaces[] = '{spacing};
    afl_slot_cfg_t s;
    s = base_slot(GEO_MESH);
    s.dst_rect = '{left: 16'd0, top: 16'd0, right: 16'd512, bottom: 16'd256};
    set_mesh(s, -0.1, 0.0, columns, spaces, rows, spaces);
    load(s, 1'b1);
    first_waits = 0;
    first_wait_passes = 0;
    started_q = 1'b0;
    start = cycle;
    passes = 0;
    fork
      begin
        for (int ty = 0; ty < 256; ty += TILE_H) begin
          for (int tx = 0; tx < 512; tx += TILE_W) begin
            send(make_pass(tx, ty, ty, ty + TILE_H, 1'b0));
            passes++;
          end
        end
      end
    join
    while (checked < 512 * 256) @(posedge clk);
    $display(
        "mesh spacing %0d: %0.3f pixels per clock, %0d of %0d passes waited %0d clocks at their start",
        1 << spacing, real'(512 * 256) / real'(cycle - start), first_wait_passes, passes - 1,
        first_waits);
    $display("PERF geom_mesh_rate_spacing%0d %0.3f", 1 << spacing,
             real'(512 * 256) / real'(cycle - start));
    repeat (50) @(posedge clk);
  endtask

  // Clocks in which a pass's first quad, other than the job's first, waits for its rows
  int first_waits;
  int first_wait_passes;
  bit waiting_q;
  bit started_q;

`ifndef AFL_BUILD_SMALL
  always @(posedge clk) begin
    if (rst_n && mesh_mode && u_dut.u_warp.g_mesh.u_mesh.fresh_q && started_q
        && u_dut.u_warp.g_mesh.u_mesh.query_mesh && !u_dut.u_warp.g_mesh.u_mesh.open) begin
      first_waits++;
      if (!waiting_q) first_wait_passes++;
      waiting_q <= 1'b1;
    end else begin
      waiting_q <= 1'b0;
    end
    if (rst_n && u_dut.u_warp.g_mesh.u_mesh.take_mesh) started_q <= 1'b1;
  end
`endif

  initial begin
    real h[3][3];
    afl_slot_cfg_t s;
    int full[] = '{Width};
    int tall[] = '{Height};
    errors = 0;
    cycle = 0;
    latency = 200;
    mesh_pitch = 4;
    mesh_columns = 0;
    mesh_rows = 0;
    mesh_mode = 1'b0;
    edge_map = 1'b0;
    first_wait_passes = 0;
    started_q = 1'b0;
    pass_s.valid = 1'b0;
    pass_s.data = '0;
    req_s.ready = 1'b1;
    cfg.cfg = afl_desc_t'(0);
    cfg.job_start = 1'b0;
    cfg.job_active = 1'b1;
    cfg.stop = 1'b0;
    cfg.surface_id = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Perspective
    s = base_slot(GEO_IPT);
    s.ctrl.ipt_mode = 1'b1;
    rotation(h, 5.0 * 3.14159265358979 / 180.0, 1.0);
    set_matrix(s, h);
    load(s, 1'b0);
    run_rows("perspective", "rotation 5 degrees");
    head_pose(h, 0.05, 0.03, 0.02, 2400.0);
    set_matrix(s, h);
    load(s, 1'b0);
    run_rows("perspective", "head pose");
    head_pose(h, -0.12, 0.08, -0.05, 1800.0);
    set_matrix(s, h);
    load(s, 1'b0);
    run_rows("perspective", "head pose, wide");
    h = '{'{1.1, 0.0, -100.0}, '{0.05, 1.0, 0.0}, '{-6.0e-5, 1.5e-4, 1.0}};
    set_matrix(s, h);
    s.ctrl.src_mask_fill = 1'b1;
    load(s, 1'b0);
    run_rows("perspective", "keystone");
    s.ctrl.src_mask_fill = 1'b0;
    // w reaches zero inside the frame, so the lower rows are invalid
    h = '{'{1.0, 0.0, 0.0}, '{0.0, 1.0, 0.0}, '{0.0, -6.0e-4, 1.0}};
    set_matrix(s, h);
    load(s, 1'b0);
    run_rows("perspective", "horizon", 1'b0);

    // Fill at the rectangle's edges, each edge hit exactly and just inside or outside
    run_edges("on the edges", 0, 8, 40, 4, 20);
    run_edges("just below the edges", -1, 9, 41, 5, 21);

    // Affine
    s = base_slot(GEO_IPT);
    rotation(h, 30.0 * 3.14159265358979 / 180.0, 0.8);
    set_matrix(s, h);
    load(s, 1'b0);
    run_rows("affine", "rotation 30 degrees at 0.8");
    h = '{'{1.02, 0.01, 3.25}, '{-0.01, 0.98, -7.5}, '{0.0, 0.0, 1.0}};
    set_matrix(s, h);
    load(s, 1'b0);
    run_rows("affine", "small correction");
    // Strong minification with rotation: most quads need several footprints
    rotation(h, 40.0 * 3.14159265358979 / 180.0, 2.5);
    set_matrix(s, h);
    load(s, 1'b0);
    run_rows("affine", "rotation 40 degrees at 2.5:1");

`ifndef AFL_BUILD_SMALL
    // Mesh
    begin
      int sp1[] = '{0};
      int sp8[] = '{3};
      int sp32[] = '{5};
      int sp128[] = '{7};
      int cols4[] = '{1000, 1096, 1000, 1000};
      int rows4[] = '{500, 580, 540, 540};
      int cspace4[] = '{3, 4, 2, 5};
      int rspace4[] = '{3, 2, 4, 5};
      s = base_slot(GEO_MESH);
      set_mesh(s, -0.12, 0.02, full, sp1, tall, sp1);
      load(s, 1'b1);
      run_rows("mesh", "barrel, spacing 1");
      set_mesh(s, 0.08, 0.0, full, sp8, tall, sp8);
      load(s, 1'b1);
      run_rows("mesh", "pincushion, spacing 8");
      set_mesh(s, -0.12, 0.02, full, sp32, tall, sp32);
      load(s, 1'b1);
      run_rows("mesh", "barrel, spacing 32");
      set_mesh(s, 0.08, 0.0, full, sp128, tall, sp128);
      load(s, 1'b1);
      run_rows("mesh", "pincushion, spacing 128");
      set_mesh(s, -0.2, 0.05, cols4, cspace4, rows4, rspace4);
      load(s, 1'b1);
      run_rows("mesh", "barrel, 4x4 regions");
    end

`endif

    foreach (mode_checked[mode]) begin
      $display("PERF geom_%s_within_1_64_pct %0.3f", mode,
               100.0 * real'(mode_within[mode]) / real'(mode_checked[mode]));
    end

`ifndef AFL_BUILD_SMALL
    // Mesh lead at 200 clocks of read latency
    run_rate(0);
    run_rate(2);
    run_rate(4);
`endif

    if (errors != 0) begin
      $fatal(1, "tb_afl_geom_warp: %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
