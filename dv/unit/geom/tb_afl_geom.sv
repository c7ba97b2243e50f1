// Unit test of afl_geom: random passes, clear rectangles and scale settings
// against a per-pixel model of the walk, the source position rule and the
// strip path's destination items
module tb_afl_geom;
  import afl_pkg::*;
  import afl_src_pkg::*;

  localparam int FillCycles = 60;
  localparam int unsigned TimeoutCycles = 2_000_000;
  localparam int unsigned Jobs = 12;
  localparam int unsigned StripJobs = 8;
  localparam int unsigned PassesPerJob = 30;
  localparam int unsigned Area = 512;
  localparam longint Unit = 64'h1_0000;
  localparam longint Half = Unit / 2;
  localparam longint Lanes = longint'(PPC);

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

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Expected requests and items. Each pass's requests are either footprint
  // requests, checked one by one, or the strip walk's segment records, of
  // which only the pass's bands are counted here.
  typedef struct {
    bit strip;
    int bands;
    int unsigned slot;
  } req_pass_t;

  afl_fp_req_t expected[$];
  req_pass_t req_passes[$];
  afl_strip_item_t expected_items[$];
  int band_count;
  bit unchecked;
  int errors;
  int cycle;
  int items;
  int strip_items;
  int strip_passes;
  int column_passes;
  int descend_passes;
  int unaligned_passes;
  int last_quad_items;
  int strip_records;
  int filled;
  int in_rate;
  int out_rate;
  bit general;
  bit strip_mix;

  // Pixels seen and filled while an edge case runs, by destination position
  bit edge_map;
  bit edge_seen[longint];
  bit edge_filled[longint];

  function automatic longint max2(input longint a, input longint b);
    return a > b ? a : b;
  endfunction

  function automatic longint min2(input longint a, input longint b);
    return a < b ? a : b;
  endfunction

  // Source position of a destination pixel along one source axis
  function automatic longint position(input int unsigned slot, input longint x, input longint y,
                                      input bit axis_y);
    afl_slot_cfg_t s;
    longint along;
    longint start;
    longint stop;
    longint d;
    longint step;
    longint origin;
    bit flip;
    s = cfg.cfg.slot[slot];
    if (axis_y ^ s.ctrl.transpose) begin
      along = y;
      start = longint'(s.dst_rect.top);
      stop  = longint'(s.dst_rect.bottom);
    end else begin
      along = x;
      start = longint'(s.dst_rect.left);
      stop  = longint'(s.dst_rect.right);
    end
    flip = axis_y ? s.ctrl.flip_y : s.ctrl.flip_x;
    step = axis_y ? longint'(s.step_y) : longint'(s.step_x);
    origin = axis_y ? longint'(s.src_rect.top) : longint'(s.src_rect.left);
    d = flip ? stop - 1 - along : along - start;
    return origin + d * step + ((step - Unit) >>> 1);
  endfunction

  function automatic longint first_tap(input longint pos, input afl_filter_len_e length);
    case (length)
      FILTER_1TAP: return (pos >>> 16) + ((pos >> 15) & 1);
      FILTER_5TAP: return (pos >>> 16) - 2;
      FILTER_10TAP: return (pos >>> 16) - 4;
      default: return pos >>> 16;
    endcase
  endfunction

  // Which passes run on the strip path: polyphase scale passes whose axes
  // have 5 or 10 taps or a step of at most their taps, and every pass with a
  // 10-tap axis
  function automatic bit strip_pass(input afl_pass_t pass);
    afl_slot_cfg_t s;
    longint taps_x;
    longint taps_y;
    s = cfg.cfg.slot[pass.slot];
    if (pass.background || s.ctrl.geo_mode != GEO_SCALE || s.ctrl.filter_mode != FILTER_POLYPHASE)
      return 1'b0;
    taps_x = tap_count(length_of(s, 1'b0));
    taps_y = tap_count(length_of(s, 1'b1));
    if (taps_x == 10 || taps_y == 10) return 1'b1;
    return (taps_x >= 5 || longint'(s.step_x) <= taps_x * Unit)
        && (taps_y >= 5 || longint'(s.step_y) <= taps_y * Unit);
  endfunction

  // First tap row of a destination line (a row, or a column under
  // transpose), clamped to within a block of the source box
  function automatic longint line_tap(input afl_pass_t pass, input longint line);
    afl_slot_cfg_t s;
    longint taps_y;
    longint box_y0;
    longint box_y1;
    longint py;
    s = cfg.cfg.slot[pass.slot];
    taps_y = tap_count(length_of(s, 1'b1));
    box_y0 = longint'(s.src_rect.top[31:16]);
    box_y1 = (longint'(s.src_rect.bottom) + Unit - 1) >> 16;
    py = s.ctrl.transpose ? position(int'(pass.slot), line, 0, 1'b1) :
        position(int'(pass.slot), 0, line, 1'b1);
    return clamp3(first_tap(py, length_of(s, 1'b1)), box_y0 - taps_y + 1, box_y1 - 1);
  endfunction

  // Requests and items of one pass
  task automatic model_pass(input afl_pass_t pass);
    afl_slot_cfg_t s;
    afl_box_t box;
    longint qx_first;
    longint qx_last;
    bit strip;
    bit column;
    bit marked;
    longint taps_y;
    longint lo;
    longint hi;
    longint rows;
    longint line_first;
    longint line_last;
    longint box_y0;
    longint box_y1;
    afl_strip_item_t pass_items[$];
    longint lows[$];
    s = cfg.cfg.slot[pass.slot];
    box = pass.background ? pass.tile_box : pass.pass_box;
    strip = strip_pass(pass);
    column = strip && s.ctrl.transpose;
    marked = 1'b0;
    taps_y = tap_count(length_of(s, 1'b1));
    box_y0 = longint'(s.src_rect.top[31:16]);
    box_y1 = (longint'(s.src_rect.bottom) + Unit - 1) >> 16;

    // Window rows, from every line of the pass
    lo = 0;
    hi = -1;
    if (strip) begin
      longint tap_min;
      longint tap_max;
      line_first = s.ctrl.transpose ? longint'(box.x0) : longint'(box.y0);
      line_last = s.ctrl.transpose ? longint'(box.x1) - 1 : longint'(box.y1) - 1;
      tap_min = line_tap(pass, line_first);
      tap_max = tap_min;
      for (longint line = line_first; line <= line_last; line++) begin
        tap_min = min2(tap_min, line_tap(pass, line));
        tap_max = max2(tap_max, line_tap(pass, line));
      end
      lo = max2(tap_min, box_y0);
      hi = min2(tap_max + taps_y - 1, box_y1 - 1);
      strip_passes++;
      if (column) column_passes++;
      if (s.ctrl.flip_y) descend_passes++;
      if (pass.tile_x % PPC != 0 || pass.tile_y % PPC != 0) unaligned_passes++;
    end
    rows = max2(hi - lo + 1, 0);
    if (strip) begin
      longint band;
      band = taps_y == 10 ? 2 : min2(5, 12 - taps_y);
      req_passes.push_back('{strip: 1'b1, bands: int'((rows + band - 1) / band),
                           slot: int'(pass.slot)});
    end else begin
      req_passes.push_back('{strip: 1'b0, bands: 0, slot: int'(pass.slot)});
    end

    qx_first = longint'(box.x0) & ~(Lanes - 1);
    qx_last  = pass.background ? qx_first : (longint'(box.x1) - 1) & ~(Lanes - 1);
    for (
        longint major = 0;
        major < (column ? longint'(box.x1) - longint'(box.x0) :
         (pass.background ? 1 : longint'(box.y1) - longint'(box.y0)));
        major++
    ) begin
      longint minor_first;
      longint minor_last;
      // Column quads are aligned to the tile
      if (column) begin
        minor_first = longint'(pass.tile_y) + ((longint'(box.y0) - longint'(pass.tile_y))
            & ~(Lanes - 1));
        minor_last = longint'(pass.tile_y) + ((longint'(box.y1) - 1 - longint'(pass.tile_y))
            & ~(Lanes - 1));
      end else begin
        minor_first = qx_first;
        minor_last  = qx_last;
      end
      for (longint minor = minor_first; minor <= minor_last; minor += Lanes) begin
        afl_src_rec_t rec;
        afl_quad_t quad;
        longint x;
        longint y;
        longint tap_x[PPC];
        longint tap_y[PPC];
        bit last;
        x = column ? longint'(box.x0) + major : minor;
        y = column ? minor : longint'(box.y0) + major;
        last = major == (column ? longint'(box.x1) - longint'(box.x0) - 1 :
            (pass.background ? 0 : longint'(box.y1) - longint'(box.y0) - 1))
            && minor == minor_last;
        quad = '0;
        rec = '0;
        quad.x = COORD_W'(x);
        quad.y = COORD_W'(y);
        quad.column = column;
        quad.slot = pass.slot;
        quad.pass_end = last;
        quad.tile_first = pass.first;
        quad.tile_last = pass.last;
        quad.job_last = pass.job_last;
        quad.background = pass.background;
        quad.tile_x = pass.tile_x;
        quad.tile_y = pass.tile_y;
        quad.tile_box = pass.tile_box;
        for (int lane = 0; lane < PPC; lane++) begin
          longint px;
          longint py;
          longint lx;
          longint ly;
          bit lane_on;
          lx = column ? x : x + longint'(lane);
          ly = column ? y + longint'(lane) : y;
          px = position(int'(pass.slot), lx, ly, 1'b0);
          py = position(int'(pass.slot), lx, ly, 1'b1);
          lane_on = !pass.background && lx >= longint'(box.x0) && lx < longint'(box.x1)
              && ly >= longint'(box.y0) && ly < longint'(box.y1);
          for (int rect = 0; rect < 8; rect++) begin
            afl_rect16_t c;
            c = cfg.cfg.clear_rect[rect];
            if (s.clear_rect_mask[rect] && lx >= longint'(c.left) && lx < longint'(c.right)
                && ly >= longint'(c.top) && ly < longint'(c.bottom)) begin
              lane_on = 1'b0;
            end
          end
          quad.lanes[lane] = lane_on;
          // Positions put a column's centre on the integer and the rectangle
          // counts edges, so the pixel is tested half a pixel further on
          quad.fill[lane] = lane_on && s.ctrl.src_mask_fill
              && (px + Half < longint'(s.src_rect.left) || px + Half >= longint'(s.src_rect.right)
              || py + Half < longint'(s.src_rect.top) || py + Half >= longint'(s.src_rect.bottom));
          tap_x[lane] = first_tap(px, length_of(s, 1'b0));
          tap_y[lane] = first_tap(py, length_of(s, 1'b1));
          rec.plan.phase_x[lane] = PHASE_W'(px >> 11);
          rec.plan.phase_y[lane] = PHASE_W'(py >> 11);
        end
        if (strip) begin
          afl_strip_item_t it;
          longint tap;
          longint first;
          tap = line_tap(pass, column ? x : y);
          first = s.ctrl.flip_y ? hi - tap : tap - lo;
          it = '0;
          it.nofetch = (quad.lanes & ~quad.fill) == '0 || rows == 0;
          it.pass_last = last;
          it.rows = strip_row_t'(rows);
          it.first = strip_first_t'(first);
          it.span = STRIP_TAP_W'(taps_y - 1);
          it.descend = s.ctrl.flip_y;
          it.one = taps_y == 1;
          it.phase = rec.plan.phase_y[0];
          it.slot = pass.slot;
          // Row quads count from the tile origin rounded down to a quad
          it.quad = STRIP_QUAD_W'(column ? (y - longint'(pass.tile_y)) >> PPC_W :
              (x >> PPC_W) - (longint'(pass.tile_x) >> PPC_W));
          if (it.quad == STRIP_QUAD_W'(STRIP_QUADS - 1)) last_quad_items++;
          it.fp16 = s.fmt.pixel_format == FMT_FP16_RGBA;
          it.clamp_unit = s.ctrl.pxlg_clamp_mode;
          it.dest = dest_pack(quad);
          pass_items.push_back(it);
          lows.push_back(s.ctrl.flip_y ? first - (taps_y - 1) : first);
        end else begin
          if (!marked) begin
            afl_strip_item_t it;
            afl_quad_t first_quad;
            first_quad = quad;
            first_quad.lanes = '0;
            first_quad.fill = '0;
            first_quad.pass_end = 1'b0;
            it = '0;
            it.foot = 1'b1;
            it.nofetch = 1'b1;
            it.slot = pass.slot;
            it.dest = dest_pack(first_quad);
            expected_items.push_back(it);
            marked = 1'b1;
          end
          rec.plan.transpose = s.ctrl.transpose;
          model_requests(pass, s, quad, rec, tap_x, tap_y);
        end
      end
    end

    // Each item hands back the rows below the next quad's lowest tap; the
    // last one hands back the pass
    for (int index = 0; index < pass_items.size(); index++) begin
      afl_strip_item_t it;
      it = pass_items[index];
      it.hand_back = index == pass_items.size() - 1 ? strip_row_t'(rows) :
          strip_row_t'(clamp3(lows[index+1], 0, rows));
      expected_items.push_back(it);
    end
  endtask

  // Requests of one quad, cut so that every request's tap blocks fit the footprint
  task automatic model_requests(input afl_pass_t pass, input afl_slot_cfg_t s,
                                input afl_quad_t quad, input afl_src_rec_t quad_rec,
                                input longint raw_x[PPC], input longint raw_y[PPC]);
    longint block_x;
    longint block_y;
    longint room_x;
    longint room_y;
    longint box_x0;
    longint box_y0;
    longint box_x1;
    longint box_y1;
    longint tx[PPC];
    longint ty[PPC];
    logic [PPC-1:0] remain;
    block_x = tap_count(length_of(s, 1'b0));
    block_y = tap_count(length_of(s, 1'b1));
    room_x  = FP_COLS - block_x;
    room_y  = FP_ROWS - block_y;
    box_x0  = longint'(s.src_rect.left[31:16]);
    box_y0  = longint'(s.src_rect.top[31:16]);
    box_x1  = (longint'(s.src_rect.right) + Unit - 1) >> 16;
    box_y1  = (longint'(s.src_rect.bottom) + Unit - 1) >> 16;
    for (int lane = 0; lane < PPC; lane++) begin
      tx[lane] = clamp3(raw_x[lane], box_x0 - block_x + 1, box_x1 - 1);
      ty[lane] = clamp3(raw_y[lane], box_y0 - block_y + 1, box_y1 - 1);
    end
    remain = quad.lanes & ~quad.fill;
    do begin
      afl_src_rec_t rec;
      logic [PPC-1:0] group;
      longint window_x;
      longint window_y;
      longint end_x;
      longint end_y;
      int left;
      int top;
      afl_fp_req_t req;
      afl_quad_t part;
      bit last;
      rec = quad_rec;
      left = -1;
      top = -1;
      group = '0;
      window_x = 0;
      window_y = 0;
      for (int lane = 0; lane < PPC; lane++) begin
        if (remain[lane] && (left < 0 || tx[lane] < tx[left])) left = lane;
      end
      for (int lane = 0; lane < PPC; lane++) begin
        if (remain[lane] && tx[lane] - tx[left] <= room_x && (top < 0 || ty[lane] < ty[top])) begin
          top = lane;
        end
      end
      for (int lane = 0; lane < PPC; lane++) begin
        group[lane] = left >= 0 && remain[lane] && tx[lane] - tx[left] <= room_x
            && ty[lane] - ty[top] <= room_y;
      end
      if (left >= 0) begin
        window_x = tx[left];
        window_y = ty[top];
      end
      end_x = window_x + block_x - 1;
      end_y = window_y + block_y - 1;
      for (int lane = 0; lane < PPC; lane++) begin
        rec.plan.col[lane] = group[lane] ? FP_COL_W'(tx[lane] - window_x) : '0;
        rec.plan.row[lane] = group[lane] ? FP_ROW_W'(ty[lane] - window_y) : '0;
        if (!group[lane]) begin
          rec.plan.phase_x[lane] = '0;
          rec.plan.phase_y[lane] = '0;
        end else begin
          end_x = max2(end_x, tx[lane] + block_x - 1);
          end_y = max2(end_y, ty[lane] + block_y - 1);
        end
      end
      remain = remain & ~group;
      rec.plan.part_lanes = group;
      last = remain == '0;
      part = quad;
      part.pass_end = quad.pass_end && last;
      rec.plan.part_last = last;
      rec.dest = dest_pack(part);
      req = '0;
      req.nofetch = pass.background || group == '0;
      req.slot = pass.slot;
      req.x = (COORD_W + 1)'(window_x);
      req.y = (COORD_W + 1)'(window_y);
      req.clamp.x0 = COORD_W'(clamp3(window_x, box_x0, box_x1 - 1));
      req.clamp.y0 = COORD_W'(clamp3(window_y, box_y0, box_y1 - 1));
      req.clamp.x1 = COORD_W'(clamp3(end_x, box_x0, box_x1 - 1) + 1);
      req.clamp.y1 = COORD_W'(clamp3(end_y, box_y0, box_y1 - 1) + 1);
      req.rec = rec;
      expected.push_back(req);
    end while (remain != '0);
  endtask

  // Filter length that places the taps: a bypassed polyphase filter takes the 1-tap choice
  function automatic afl_filter_len_e length_of(input afl_slot_cfg_t s, input bit vertical);
    if (s.ctrl.filter_bypass && s.ctrl.filter_mode == FILTER_POLYPHASE) return FILTER_1TAP;
    return vertical ? s.sclr.length_y : s.sclr.length_x;
  endfunction

  function automatic longint tap_count(input afl_filter_len_e length);
    case (length)
      FILTER_2TAP: return 2;
      FILTER_5TAP: return 5;
      FILTER_10TAP: return 10;
      default: return 1;
    endcase
  endfunction

  function automatic longint clamp3(input longint value, input longint low, input longint high);
    return value < low ? low : (value > high ? high : value);
  endfunction

  // Job configuration
  task automatic configure();
    afl_desc_t desc;
    desc = afl_desc_t'(0);
    for (int rect = 0; rect < 8; rect++) begin
      int unsigned left = $urandom_range(0, Area - 1);
      int unsigned top = $urandom_range(0, Area - 1);
      desc.clear_rect[rect].left = 16'(left);
      desc.clear_rect[rect].top = 16'(top);
      desc.clear_rect[rect].right = 16'(left + $urandom_range(0, 120));
      desc.clear_rect[rect].bottom = 16'(top + $urandom_range(0, 120));
    end
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      afl_slot_cfg_t s;
      int unsigned left = $urandom_range(0, Area / 2);
      int unsigned top = $urandom_range(0, Area / 2);
      int unsigned width = $urandom_range(1, Area / 2);
      int unsigned height = $urandom_range(1, Area / 2);
      longint src_left;
      longint src_top;
      s = '0;
      s.ctrl.enable = 1'b1;
      s.ctrl.geo_mode = GEO_SCALE;
      s.clear_rect_mask = $urandom_range(0, 3) == 0 ? 8'($urandom()) : 8'h00;
      s.dst_rect.left = 16'(left);
      s.dst_rect.top = 16'(top);
      s.dst_rect.right = 16'(left + width);
      s.dst_rect.bottom = 16'(top + height);
      s.step_x = 32'(Unit);
      s.step_y = 32'(Unit);
      if (general) begin
        s.ctrl.flip_x = 1'($urandom());
        s.ctrl.flip_y = 1'($urandom());
        s.ctrl.transpose = 1'($urandom());
        s.step_x = $urandom_range(32'h4000, 32'h4_0000);
        s.step_y = $urandom_range(32'h4000, 32'h4_0000);
        s.sclr.length_x = afl_filter_len_e'($urandom_range(0, 3));
        s.sclr.length_y = afl_filter_len_e'($urandom_range(0, 3));
        s.ctrl.filter_bypass = $urandom_range(0, 3) == 0;
        s.ctrl.filter_mode = $urandom_range(0, 3) == 0 ? FILTER_CONV2D : FILTER_POLYPHASE;
        // The convolution takes 2-tap lengths at 1:1
        if (s.ctrl.filter_mode == FILTER_CONV2D) begin
          s.sclr.length_x = FILTER_2TAP;
          s.sclr.length_y = FILTER_2TAP;
          s.step_x = 32'(Unit);
          s.step_y = 32'(Unit);
        end
      end
      if (strip_mix) begin
        s.ctrl.flip_x = 1'($urandom());
        s.ctrl.flip_y = 1'($urandom());
        s.ctrl.transpose = 1'($urandom());
        s.step_x = pick_step();
        s.step_y = pick_step();
        s.sclr.length_x = afl_filter_len_e'($urandom_range(0, 3));
        s.sclr.length_y = afl_filter_len_e'($urandom_range(0, 3));
        s.fmt.pixel_format = $urandom_range(0, 3) == 0 ? FMT_FP16_RGBA : afl_format_e'(0);
        s.ctrl.pxlg_clamp_mode = 1'($urandom());
        s.ctrl.filter_bypass = $urandom_range(0, 7) == 0;
        s.ctrl.filter_mode = FILTER_POLYPHASE;
      end
      src_left = longint'($urandom_range(0, 300)) * Unit;
      src_top  = longint'($urandom_range(0, 300)) * Unit;
      if ($urandom_range(0, 1) == 1) begin
        src_left += longint'($urandom_range(0, 32'hFFFF));
        src_top += longint'($urandom_range(0, 32'hFFFF));
      end
      s.src_rect.left = 32'(src_left);
      s.src_rect.top = 32'(src_top);
      s.src_rect.right = 32'(src_left + longint'(width) * Unit - $urandom_range(0, 3) * Unit);
      s.src_rect.bottom = 32'(src_top + longint'(height) * Unit - $urandom_range(0, 3) * Unit);
      s.ctrl.src_mask_fill = 1'($urandom());
      desc.slot[slot] = s;
    end
    cfg.cfg = desc;
  endtask

  // Scale steps of the strip jobs: mostly 1:1, 2:1 and 4:1, some upscales
  function automatic logic [31:0] pick_step();
    case ($urandom_range(
        0, 4
    ))
      0: return 32'h1_0000;
      1: return 32'h2_0000;
      2: return 32'h4_0000;
      3: return $urandom_range(32'h4000, 32'h1_0000);
      default: return $urandom_range(32'h1_0000, 32'h4_0000);
    endcase
  endfunction

  // A random pass over a random tile
  function automatic afl_pass_t random_pass();
    afl_pass_t   pass;
    afl_rect16_t dst;
    int unsigned slot = $urandom_range(0, NUM_SLOTS - 1);
    int unsigned tile_x = $urandom_range(0, Area - TILE_W);
    int unsigned tile_y = $urandom_range(0, Area - TILE_H);
    // Mostly tiles that meet the slot's destination, often at its edges
    dst = cfg.cfg.slot[slot].dst_rect;
    if ($urandom_range(0, 4) != 0) begin
      tile_x = $urandom_range(32'(max2(longint'(dst.left) - longint'(TILE_W) + 1, 0)),
                              32'(dst.right) - 1);
      tile_y = $urandom_range(32'(max2(longint'(dst.top) - longint'(TILE_H) + 1, 0)),
                              32'(dst.bottom) - 1);
    end
    pass = '0;
    pass.tile_x = 16'(tile_x);
    pass.tile_y = 16'(tile_y);
    pass.tile_box.x0 = 16'(tile_x);
    pass.tile_box.y0 = 16'(tile_y);
    pass.tile_box.x1 = 16'(tile_x + TILE_W);
    pass.tile_box.y1 = 16'(tile_y + TILE_H);
    if ($urandom_range(0, 1) == 1) begin
      pass.tile_box.x0 = 16'(tile_x + $urandom_range(0, TILE_W - 1));
      pass.tile_box.x1 = 16'($urandom_range(pass.tile_box.x0 + 1, tile_x + TILE_W));
      pass.tile_box.y0 = 16'(tile_y + $urandom_range(0, TILE_H - 1));
      pass.tile_box.y1 = 16'($urandom_range(pass.tile_box.y0 + 1, tile_y + TILE_H));
    end
    pass.slot = SLOT_W'(slot);
    pass.pass_box.x0 = 16'(max2(pass.tile_box.x0, dst.left));
    pass.pass_box.y0 = 16'(max2(pass.tile_box.y0, dst.top));
    pass.pass_box.x1 = 16'(min2(pass.tile_box.x1, dst.right));
    pass.pass_box.y1 = 16'(min2(pass.tile_box.y1, dst.bottom));
    if (pass.pass_box.x0 >= pass.pass_box.x1 || pass.pass_box.y0 >= pass.pass_box.y1
        || $urandom_range(
            0, 9
        ) == 0) begin
      pass.background = 1'b1;
      pass.pass_box   = '0;
    end
    pass.first = 1'($urandom());
    pass.last  = 1'($urandom());
    return pass;
  endfunction

  task automatic note_quad(input afl_quad_t q);
    for (int lane = 0; lane < PPC; lane++) begin
      longint x;
      longint y;
      longint key;
      if (!q.lanes[lane]) continue;
      x = q.column ? longint'(q.x) : longint'(q.x) + longint'(lane);
      y = q.column ? longint'(q.y) + longint'(lane) : longint'(q.y);
      key = (y << 16) + x;
      edge_seen[key] = 1'b1;
      if (q.fill[lane]) edge_filled[key] = 1'b1;
    end
  endtask

  // Request monitor
  always @(posedge clk) begin
    if (rst_n && !unchecked && req_s.valid && req_s.ready) begin
      items++;
      if (req_passes.size() == 0) begin
        errors++;
        $error("geom: request with no pass open");
      end else if (req_passes[0].strip) begin
        afl_strip_rec_t rec;
        rec = req_s.data.rec;
        strip_records++;
        if (!rec.strip || int'(req_s.data.slot) != req_passes[0].slot) begin
          errors++;
          if (errors < 10) begin
            $error("geom: request %0d should be a segment record of slot %0d: %p", items,
                   req_passes[0].slot, req_s.data);
          end
        end
        if (rec.seg.band_last) begin
          band_count++;
        end
        if (band_count >= req_passes[0].bands) begin
          void'(req_passes.pop_front());
          band_count = 0;
        end
      end else if (expected.size() == 0) begin
        errors++;
        $error("geom: request with nothing expected");
      end else begin
        afl_fp_req_t  want;
        afl_src_rec_t rec;
        want = expected.pop_front();
        rec  = req_s.data.rec;
        if (edge_map) note_quad(dest_unpack(rec.dest));
        rec = want.rec;
        if (rec.dest.fill != '0) begin
          filled++;
        end
        if (rec.dest.pass_end) begin
          void'(req_passes.pop_front());
        end
        if (req_s.data !== want) begin
          errors++;
          if (errors < 10) begin
            $error("geom: request %0d\n got  %p\n want %p", items, afl_src_rec_t'(req_s.data.rec),
                   afl_src_rec_t'(want.rec));
            $display(" got  x %0d y %0d clamp %p nofetch %0d", req_s.data.x, req_s.data.y,
                     req_s.data.clamp, req_s.data.nofetch);
            $display(" want x %0d y %0d clamp %p nofetch %0d", want.x, want.y, want.clamp,
                     want.nofetch);
          end
        end
      end
    end
  end

  // Item monitor
  always @(posedge clk) begin
    if (rst_n && !unchecked && item_s.valid && item_s.ready) begin
      strip_items++;
      if (expected_items.size() == 0) begin
        errors++;
        $error("geom: item with nothing expected");
      end else begin
        afl_strip_item_t want;
        want = expected_items.pop_front();
        if (edge_map && !item_s.data.foot) note_quad(dest_unpack(item_s.data.dest));
        if (item_s.data !== want) begin
          errors++;
          if (errors < 10) begin
            $error("geom: item %0d\n got  %p\n want %p", strip_items, item_s.data, want);
          end
        end
      end
    end
  end

  function automatic bit all_seen();
    return expected.size() == 0 && req_passes.size() == 0 && expected_items.size() == 0;
  endfunction

  // Output pacing
  always @(negedge clk) begin
    req_s.ready  = $urandom_range(0, 99) < out_rate;
    item_s.ready = $urandom_range(0, 99) < out_rate;
  end

  // One pass through the input handshake
  task automatic send_pass(input afl_pass_t pass);
    pass_s.valid = 1'b1;
    pass_s.data  = pass;
    @(posedge clk);
    while (!pass_s.ready) begin
      @(posedge clk);
    end
    @(negedge clk);
  endtask

  // Pass driver
  task automatic run_job(output int cycles, output int outputs);
    int start_items;
    int start_strip_items;
    int start_cycle;
    configure();
    start_items = items;
    start_strip_items = strip_items;
    start_cycle = cycle;
    @(negedge clk);
    for (int count = 0; count < PassesPerJob; count++) begin
      afl_pass_t pass;
      pass = random_pass();
      model_pass(pass);
      while ($urandom_range(
          0, 99
      ) >= in_rate) begin
        pass_s.valid = 1'b0;
        @(negedge clk);
      end
      send_pass(pass);
    end
    pass_s.valid = 1'b0;
    while (!all_seen()) begin
      @(posedge clk);
    end
    cycles  = cycle - start_cycle;
    // Requests and items leave side by side
    outputs = int'(max2(items - start_items, strip_items - start_strip_items));
    repeat (4) @(posedge clk);
  endtask

  always @(posedge clk) begin
    cycle++;
  end

  // A reset while passes are on both paths: nothing from before it may come
  // out afterwards, and the next job starts in the first clock after it
  task automatic run_reset_job(input int passes, input int wait_cycles);
    configure();
    unchecked = 1'b1;
    @(negedge clk);
    for (int count = 0; count < passes; count++) begin
      send_pass(random_pass());
    end
    pass_s.valid = 1'b0;
    repeat (wait_cycles) @(negedge clk);
    rst_n = 1'b0;
    expected.delete();
    req_passes.delete();
    expected_items.delete();
    band_count = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    unchecked = 1'b0;
  endtask

  task automatic run_downscale(input string name, input logic [31:0] step,
                               input afl_filter_len_e length, input bit transpose = 1'b0);
    afl_desc_t desc;
    afl_slot_cfg_t s;
    int start_items;
    int start_cycle;
    int quads;
    bit strip;
    desc = afl_desc_t'(0);
    s = '0;
    s.ctrl.enable = 1'b1;
    s.ctrl.geo_mode = GEO_SCALE;
    s.dst_rect = '{left: 16'd0, top: 16'd0, right: 16'd256, bottom: 16'd128};
    s.src_rect = '{left: 32'd0, top: 32'd0, right: 32'd256 * step, bottom: 32'd128 * step};
    if (transpose) begin
      s.src_rect = '{left: 32'd0, top: 32'd0, right: 32'd128 * step, bottom: 32'd256 * step};
    end
    s.step_x = step;
    s.step_y = step;
    s.sclr.length_x = length;
    s.sclr.length_y = length;
    s.ctrl.transpose = transpose;
    desc.slot[0] = s;
    cfg.cfg = desc;
    start_items = items;
    start_cycle = cycle;
    quads = 0;
    @(negedge clk);
    for (int ty = 0; ty < 128; ty += TILE_H) begin
      for (int tx = 0; tx < 256; tx += TILE_W) begin
        afl_pass_t pass;
        pass = '0;
        pass.tile_x = 16'(tx);
        pass.tile_y = 16'(ty);
        pass.tile_box = '{x0: 16'(tx), y0: 16'(ty), x1: 16'(tx + TILE_W), y1: 16'(ty + TILE_H)};
        pass.pass_box = pass.tile_box;
        pass.first = 1'b1;
        pass.last = 1'b1;
        model_pass(pass);
        strip = strip_pass(pass);
        quads += TILE_W / PPC * TILE_H;
        send_pass(pass);
      end
    end
    pass_s.valid = 1'b0;
    while (!all_seen()) @(posedge clk);
    // A strip pass's quads leave as items, a footprint pass's as requests
    $display("scale %s: %s path, %0.3f requests per quad, %0.3f pixels per clock", name,
             strip ? "strip" : "footprint", real'(items - start_items) / real'(quads),
             real'(quads * PPC) / real'(cycle - start_cycle));
    $display("PERF geom_scale_%s_pixels_per_clock %0.3f", name,
             real'(quads * PPC) / real'(cycle - start_cycle));
  endtask

  function automatic afl_slot_cfg_t edge_slot(
      input int src_width, input int src_height, input int dst_width, input int dst_height,
      input logic [31:0] step, input afl_filter_len_e length);
    afl_slot_cfg_t s;
    s = '0;
    s.ctrl.enable = 1'b1;
    s.ctrl.geo_mode = GEO_SCALE;
    s.ctrl.src_mask_fill = 1'b1;
    s.dst_rect = '{left: 16'd0, top: 16'd0, right: 16'(dst_width), bottom: 16'(dst_height)};
    s.src_rect = '{
        left: 32'd0,
        top: 32'd0,
        right: 32'(src_width) << 16,
        bottom: 32'(src_height) << 16
    };
    s.step_x = step;
    s.step_y = step;
    s.sclr.length_x = length;
    s.sclr.length_y = length;
    return s;
  endfunction

  // One slot over its whole destination. Exactly the pixels of destination
  // column fill_column and row fill_row must be filled (-1 for none), as
  // worked out by hand for each case.
  task automatic run_edge(input string name, input afl_slot_cfg_t s, input int fill_column,
                          input int fill_row);
    afl_desc_t desc;
    int width;
    int height;
    int wrong;
    int count;
    desc = afl_desc_t'(0);
    desc.slot[0] = s;
    cfg.cfg = desc;
    width = int'(s.dst_rect.right);
    height = int'(s.dst_rect.bottom);
    edge_seen.delete();
    edge_filled.delete();
    edge_map = 1'b1;
    @(negedge clk);
    for (int ty = 0; ty < height; ty += TILE_H) begin
      for (int tx = 0; tx < width; tx += TILE_W) begin
        afl_pass_t pass;
        pass = '0;
        pass.tile_x = 16'(tx);
        pass.tile_y = 16'(ty);
        pass.tile_box = '{x0: 16'(tx), y0: 16'(ty), x1: 16'(tx + TILE_W), y1: 16'(ty + TILE_H)};
        pass.pass_box = '{
            x0: 16'(tx),
            y0: 16'(ty),
            x1: 16'(min2(tx + TILE_W, width)),
            y1: 16'(min2(ty + TILE_H, height))
        };
        pass.first = 1'b1;
        pass.last = 1'b1;
        model_pass(pass);
        send_pass(pass);
      end
    end
    pass_s.valid = 1'b0;
    while (!all_seen()) @(posedge clk);
    edge_map = 1'b0;

    wrong = 0;
    count = 0;
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        longint key;
        bit want;
        key  = (longint'(y) << 16) + longint'(x);
        want = x == fill_column || y == fill_row;
        if (edge_filled.exists(key)) count++;
        if (!edge_seen.exists(key) || edge_filled.exists(key) != want) begin
          wrong++;
          if (wrong <= 4) begin
            $error("edge %s: pixel (%0d, %0d) seen %0d filled %0d, want filled %0d", name, x, y,
                   edge_seen.exists(key), edge_filled.exists(key), want);
          end
        end
      end
    end
    errors += wrong;
    $display("edge %s: %0d of %0d pixels filled, %0d wrong", name, count, width * height, wrong);
  endtask

  // Watchdog
  initial begin
    repeat (TimeoutCycles) @(posedge clk);
    $fatal(1, "tb_afl_geom: watchdog expired");
  end

  initial begin
    errors = 0;
    cycle = 0;
    items = 0;
    filled = 0;
    general = 1'b0;
    strip_mix = 1'b0;
    strip_items = 0;
    strip_records = 0;
    strip_passes = 0;
    column_passes = 0;
    descend_passes = 0;
    unaligned_passes = 0;
    last_quad_items = 0;
    band_count = 0;
    unchecked = 1'b0;
    edge_map = 1'b0;
    in_rate = 100;
    out_rate = 100;
    pass_s.valid = 1'b0;
    pass_s.data = '0;
    mesh.req_ready = 1'b1;
    mesh.resp_valid = 1'b0;
    mesh.resp_data = '0;
    mesh.resp_tag = '0;
    mesh.resp_last = 1'b0;
    mesh.resp_err = 1'b0;
    cfg.cfg = afl_desc_t'(0);
    cfg.job_start = 1'b0;
    cfg.job_active = 1'b0;
    cfg.stop = 1'b0;
    cfg.surface_id = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    for (int job = 0; job < Jobs; job++) begin
      int cycles;
      int outputs;
      general  = job >= Jobs / 2;
      in_rate  = job == 0 ? 100 : $urandom_range(20, 100);
      out_rate = job == 0 ? 100 : $urandom_range(20, 100);
      run_job(cycles, outputs);
      // One output per clock at full rate, after the pipeline fills
      if (job == 0) begin
        $display("full rate: %0d outputs in %0d cycles", outputs, cycles);
      end
      if (job == 0 && cycles > outputs + FillCycles) begin
        errors++;
        $error("%0d outputs took %0d cycles at full rate", outputs, cycles);
      end
    end

    // Strip and footprint passes mixed, every tap count, flips and transpose,
    // and resets with both paths busy
    general   = 1'b0;
    strip_mix = 1'b1;
    for (int job = 0; job < StripJobs; job++) begin
      int cycles;
      int outputs;
      in_rate  = $urandom_range(20, 100);
      out_rate = $urandom_range(20, 100);
      if (job % 4 == 3) begin
        run_reset_job($urandom_range(2, 12), $urandom_range(0, 600));
      end
      run_job(cycles, outputs);
    end
    strip_mix = 1'b0;
    $display("strip: %0d passes, %0d in column quads, %0d descending, %0d items, %0d records",
             strip_passes, column_passes, descend_passes, strip_items, strip_records);
    $display("strip: %0d passes on unaligned tiles, %0d items in the ring row's last quad",
             unaligned_passes, last_quad_items);
    if (column_passes == 0 || descend_passes == 0) begin
      errors++;
      $error("no transposed or no descending strip pass was run");
    end
    if (unaligned_passes == 0 || last_quad_items == 0) begin
      errors++;
      $error("no strip pass on an unaligned tile or in the ring row's last quad");
    end

    // Rates of downscales, one slot over a 256x128 destination
    in_rate  = 100;
    out_rate = 100;
    run_downscale("2to1_5tap", 32'h2_0000, FILTER_5TAP);
    run_downscale("4to1_5tap", 32'h4_0000, FILTER_5TAP);
    run_downscale("2to1_2tap", 32'h2_0000, FILTER_2TAP);
    run_downscale("4to1_2tap", 32'h4_0000, FILTER_2TAP);
    run_downscale("4to1_1tap", 32'h4_0000, FILTER_1TAP);
    run_downscale("1to1_10tap", 32'h1_0000, FILTER_10TAP);
    run_downscale("4to1_10tap", 32'h4_0000, FILTER_10TAP);
    run_downscale("1to1_10tap_transposed", 32'h1_0000, FILTER_10TAP, 1'b1);

    // Fill at the source rectangle's edges. At 2x up an edge-aligned
    // destination samples exactly inside, and one more column or row lands a
    // quarter pixel past the far edge. At 2:1 over 31x15 source pixels the
    // last column and row land exactly on the far edges.
    begin
      afl_slot_cfg_t s;
      s = edge_slot(16, 8, 32, 16, 32'h8000, FILTER_1TAP);
      run_edge("2x up 32x16", s, -1, -1);
      s = edge_slot(16, 8, 33, 17, 32'h8000, FILTER_1TAP);
      run_edge("2x up 33x17", s, 32, 16);
      s.ctrl.flip_x = 1'b1;
      s.ctrl.flip_y = 1'b1;
      run_edge("2x up 33x17 flipped", s, 0, 0);
      s = edge_slot(16, 8, 17, 33, 32'h8000, FILTER_1TAP);
      s.ctrl.transpose = 1'b1;
      run_edge("2x up 17x33 transposed", s, 16, 32);
      s = edge_slot(31, 15, 16, 8, 32'h2_0000, FILTER_1TAP);
      run_edge("2:1 down 16x8", s, 15, 7);
      s = edge_slot(31, 15, 16, 8, 32'h2_0000, FILTER_5TAP);
      run_edge("2:1 down 16x8 5-tap", s, 15, 7);
    end

    if (errors != 0) begin
      $fatal(1, "tb_afl_geom: %0d errors", errors);
    end
    $display("geom: %0d requests checked, %0d with fill lanes", items, filled);
    $display("PASS");
    $finish;
  end

endmodule
