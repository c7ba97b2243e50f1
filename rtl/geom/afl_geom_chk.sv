// Assertions for afl_geom
module afl_geom_chk
  import afl_pkg::*;
  import afl_src_pkg::*;
  import afl_geom_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           pass_valid,
    input logic                           pass_ready,
    input afl_pass_t                      pass_data,
    input logic                           ctx_valid,
    input logic                           ctx_ready,
    input afl_geom_ctx_t                  ctx,
    input logic                           order_valid,
    input logic                           order_ready,
    input logic                           walk_ctx_valid,
    input logic                           walk_ctx_ready,
    input logic                           strip_ctx_push,
    input logic                           strip_ctx_ready,
    input logic                           merge_valid,
    input logic                           merge_ready,
    input afl_fp_req_t                    merge_req,
    input logic                           seg_last,
    input logic                           req_valid,
    input logic                           req_ready,
    input afl_fp_req_t                    req_data,
    input logic                           item_valid,
    input logic                           item_ready,
    input afl_strip_item_t                item_data,
    input logic                           mesh_req_valid,
    input logic                           mesh_req_ready,
    input logic            [  ADDR_W-1:0] mesh_req_addr,
    input logic            [         7:0] mesh_req_len,
    input logic            [RD_TAG_W-1:0] mesh_req_tag,
    input logic                           mesh_resp_valid,
    input logic            [RD_TAG_W-1:0] mesh_resp_tag,
    input logic                           mesh_resp_last,
    input afl_desc_t                      cfg_bank,
    input logic                           fp_lanes_valid,
    input logic                           fp_lanes_ready,
    input afl_geom_lanes_t                fp_lanes,
    input logic                           fp_taps_valid,
    input logic                           fp_taps_ready,
    input afl_geom_taps_t                 fp_taps
);

  localparam int unsigned Depth = 64;
  localparam int unsigned PtrW = $clog2(Depth);

  afl_src_rec_t rec;
  afl_quad_t quad;
  logic strip_rec;
  logic fp_req;
  logic pass_take;
  logic req_take;
  logic fp_take;

  assign rec = afl_src_rec_t'(req_data.rec);
  assign quad = dest_unpack(rec.dest);
  assign strip_rec = req_data.rec[FP_REC_W-1];
  assign fp_req = req_valid && !strip_rec;
  assign pass_take = pass_valid && pass_ready;
  assign req_take = req_valid && req_ready;
  assign fp_take = req_take && !strip_rec;

  // Lanes that lie inside the tile box
  function automatic logic [PPC-1:0] lanes_in_box(input afl_quad_t q);
    for (int lane = 0; lane < PPC; lane++) begin
      afl_coord_t x;
      afl_coord_t y;
      x = q.column ? q.x : q.x + COORD_W'(lane);
      y = q.column ? q.y + COORD_W'(lane) : q.y;
      lanes_in_box[lane] = x >= q.tile_box.x0 && x < q.tile_box.x1 && y >= q.tile_box.y0
          && y < q.tile_box.y1;
    end
  endfunction

  // A quad record belongs to a pass
  function automatic logic same_pass(input afl_quad_t q, input afl_pass_t pass);
    return q.slot == pass.slot && q.tile_x == pass.tile_x && q.tile_y == pass.tile_y
        && q.tile_box == pass.tile_box && q.background == pass.background
        && q.tile_first == pass.first && q.tile_last == pass.last && q.job_last == pass.job_last;
  endfunction

  // Passes set up and not yet ended, in order, once for the requests and once
  // for the items
  typedef struct packed {
    afl_pass_t  pass;
    logic       strip;
    strip_row_t rows;
  } open_t;

  open_t passes_q[Depth];
  logic [PtrW-1:0] tail_q;
  logic [PtrW-1:0] req_head_q;
  logic [PtrW:0] req_count_q;
  logic [PtrW-1:0] item_head_q;
  logic [PtrW:0] item_count_q;
  open_t req_head;
  open_t item_head;
  logic ctx_take;
  logic order_take;
  logic walk_take;
  logic strip_take;
  logic merge_take;
  logic merge_strip;
  logic merge_end;
  afl_src_rec_t merge_rec;
  afl_quad_t merge_quad;
  logic item_take;
  logic item_end;
  afl_quad_t item_quad;

  assign ctx_take = ctx_valid && ctx_ready;
  assign order_take = order_valid && order_ready;
  assign walk_take = walk_ctx_valid && walk_ctx_ready;
  assign strip_take = strip_ctx_push && strip_ctx_ready;
  assign merge_take = merge_valid && merge_ready;
  assign merge_rec = afl_src_rec_t'(merge_req.rec);
  assign merge_quad = dest_unpack(merge_rec.dest);
  assign merge_strip = merge_req.rec[FP_REC_W-1];
  assign merge_end = merge_strip ? seg_last : merge_quad.pass_end;
  assign req_head = passes_q[req_head_q];
  assign item_take = item_valid && item_ready;
  assign item_end = item_data.foot || item_data.pass_last;
  assign item_quad = dest_unpack(item_data.dest);
  assign item_head = passes_q[item_head_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_q <= '0;
      req_head_q <= '0;
      req_count_q <= '0;
      item_head_q <= '0;
      item_count_q <= '0;
    end else begin
      // The request order and the walk take a context on their own clocks
      if (ctx_valid) begin
        passes_q[tail_q] <= '{pass: ctx.pass, strip: ctx.strip, rows: ctx.rows};
      end
      if (ctx_take) begin
        tail_q <= tail_q + 1'b1;
      end
      if (merge_take && merge_end) begin
        req_head_q <= req_head_q + 1'b1;
      end
      if (item_take && item_end) begin
        item_head_q <= item_head_q + 1'b1;
      end
      req_count_q  <= req_count_q + (PtrW + 1)'(order_take) - (PtrW + 1)'(merge_take && merge_end);
      item_count_q <= item_count_q + (PtrW + 1)'(walk_take) - (PtrW + 1)'(item_take && item_end);
    end
  end

  // Handshakes
  a_pass_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_valid && !pass_ready |=> pass_valid && $stable(
      pass_data
  ));

  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      req_data
  ));

  a_req_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(req_valid));

  // Quads
  a_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) fp_req |-> quad.x[PPC_W-1:0] == '0);

  a_in_tile :
  assert property (@(posedge clk) disable iff (!rst_n)
      fp_req |-> !quad.column && quad.y >= quad.tile_box.y0 && quad.y < quad.tile_box.y1
      && quad.x + COORD_W'(PPC) > quad.tile_box.x0 && quad.x < quad.tile_box.x1
      && (quad.lanes & ~lanes_in_box(
      quad
  )) == '0);

  a_fill_in_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) fp_req |-> (quad.fill & ~quad.lanes) == '0);

  a_background :
  assert property (@(posedge clk) disable iff (!rst_n)
      fp_req && quad.background |-> req_data.nofetch && quad.lanes == '0 && quad.pass_end);

  a_fetch_needs_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      fp_req && !req_data.nofetch |-> (quad.lanes & ~quad.fill) != '0);

  // Order: every request and every item belongs to the oldest pass open on
  // its stream, and the pass's last one closes it
  a_req_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_take |-> req_count_q != 0 && merge_strip == req_head.strip
      && (merge_strip ? merge_req.slot == req_head.pass.slot : same_pass(
      merge_quad, req_head.pass
  )));

  a_item_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_take |-> item_count_q != 0 && item_data.foot == !item_head.strip
      && item_data.slot == item_head.pass.slot && same_pass(
      item_quad, item_head.pass
  ));

  // The source-row walk's bands add up to the rows the items count
  afl_strip_rec_t merge_seg;
  logic [STRIP_ROW_W:0] band_sum_q;
  logic [STRIP_ROW_W:0] band_sum;

  assign merge_seg = afl_strip_rec_t'(merge_req.rec);
  assign band_sum = band_sum_q + (merge_seg.seg.band_last ?
      (STRIP_ROW_W + 1)'(merge_seg.seg.band_rows) : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      band_sum_q <= '0;
    end else if (merge_take && merge_strip) begin
      band_sum_q <= seg_last ? '0 : band_sum;
    end
  end

  a_walk_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_take && merge_strip && seg_last |-> band_sum == (STRIP_ROW_W + 1)'(req_head.rows));

  a_pass_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_take |-> req_count_q < (PtrW + 1)'(Depth) && item_count_q < (PtrW + 1)'(Depth));

  // Context fork: a context leaves as soon as the walk, the request order
  // and, for a strip pass, the strip walk's queue each have it
  logic walk_got_q;
  logic order_got_q;
  logic strip_got_q;
  logic walk_done;
  logic order_done;
  logic strip_done;

  always_ff @(posedge clk) begin
    if (!rst_n || ctx_take) begin
      walk_got_q  <= 1'b0;
      order_got_q <= 1'b0;
      strip_got_q <= 1'b0;
    end else begin
      if (walk_take) walk_got_q <= 1'b1;
      if (order_take) order_got_q <= 1'b1;
      if (strip_take) strip_got_q <= 1'b1;
    end
  end

  assign walk_done  = walk_got_q || walk_take;
  assign order_done = order_got_q || order_take;
  assign strip_done = !ctx.strip || strip_got_q || strip_take;

  a_fork_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_valid && walk_done && order_done && strip_done |-> ctx_ready);

  a_fork_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(walk_got_q && walk_ctx_valid) && !(order_got_q && order_valid)
      && !(strip_got_q && strip_ctx_push));

  // Requests of one quad: consecutive, same quad, lanes split without overlap
  logic part_open_q;
  logic [PPC-1:0] part_seen_q;
  afl_quad_t part_quad_q;
  logic [PPC-1:0] live;

  assign live = quad.lanes & ~quad.fill;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      part_open_q <= 1'b0;
      part_seen_q <= '0;
    end else if (fp_take) begin
      part_open_q <= !rec.plan.part_last;
      part_seen_q <= rec.plan.part_last ? '0 : part_seen_q | rec.plan.part_lanes;
    end
  end

  always_ff @(posedge clk) begin
    if (fp_take) begin
      part_quad_q <= quad;
    end
  end

  a_part_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      fp_req |-> (rec.plan.part_lanes & ~live) == '0 && (rec.plan.part_lanes & part_seen_q) == '0);

  a_part_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      fp_req && rec.plan.part_last |-> (part_seen_q | rec.plan.part_lanes) == live);

  a_part_same_quad :
  assert property (@(posedge clk) disable iff (!rst_n)
      fp_req && part_open_q |-> quad.x == part_quad_q.x && quad.y == part_quad_q.y
      && quad.slot == part_quad_q.slot && quad.lanes == part_quad_q.lanes);

  a_part_pass_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      fp_req && !rec.plan.part_last |-> !quad.pass_end && !req_data.nofetch);

  // Tap blocks inside the footprint
  a_part_fits :
  assert property (@(posedge clk) disable iff (!rst_n) fp_req && rec.plan.warp |-> taps_fit(
      rec.plan
  ));

  function automatic logic taps_fit(input afl_src_plan_t plan);
    for (int lane = 0; lane < PPC; lane++) begin
      if (plan.part_lanes[lane] && (plan.col[lane] > FP_COL_W'(FP_COLS - 4)
          || plan.row[lane] > FP_ROW_W'(FP_ROWS - 4))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Items: hand-backs never fall within a pass and reach every row at its
  // end, and every tap range meets the pass's rows
  strip_row_t hand_back_q;
  logic item_open_q;
  int first;
  int span;
  int rows;

  assign first = int'(item_data.first);
  assign span  = int'(item_data.span);
  assign rows  = int'(item_data.rows);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      item_open_q <= 1'b0;
    end else if (item_take) begin
      item_open_q <= !item_end;
    end
  end

  always_ff @(posedge clk) begin
    if (item_take) begin
      hand_back_q <= item_data.hand_back;
    end
  end

  a_item_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_valid && !item_ready |=> item_valid && $stable(
      item_data
  ));

  a_item_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(item_valid));

  a_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_valid && item_data.foot |-> item_data.nofetch && !item_data.pass_last
      && !item_quad.pass_end && !item_open_q);

  a_pass_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_valid && !item_data.foot |-> item_quad.pass_end == item_data.pass_last
      && item_data.hand_back <= item_data.rows
      && (!item_data.pass_last || item_data.hand_back == item_data.rows));

  a_hand_back_rises :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_valid && item_open_q |-> item_data.hand_back >= hand_back_q);

  a_taps_in_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_valid && !item_data.foot && rows != 0 |-> (item_data.descend ?
      first >= 0 && first - span <= rows - 1 : first <= rows - 1 && first + span >= 0));

  a_item_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_valid && !item_data.foot |-> (item_quad.lanes & ~lanes_in_box(
      item_quad
  )) == '0 && (item_quad.fill & ~item_quad.lanes) == '0 && !item_quad.background &&
      (item_quad.column ? item_data.dest.quad_y[PPC_W-1:0] == '0 : item_quad.x[PPC_W-1:0] == '0));

  a_item_nofetch :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_valid && !item_data.foot |-> item_data.nofetch ==
      ((item_quad.lanes & ~item_quad.fill) == '0 || rows == 0));

  // Fill lanes at the footprint stages
  localparam int unsigned FillDepth = 4;
  localparam int unsigned FillPtrW = $clog2(FillDepth);
  localparam int unsigned WideW = POS_W + 2;

  typedef logic signed [WideW-1:0] wide_pos_t;

  // A lane is filled when its warp is invalid, or under SrcMaskPixelFillMode
  // when its position plus half a pixel leaves the source rectangle
  function automatic logic [PPC-1:0] fill_rule(input afl_geom_lanes_t l, input afl_desc_t bank);
    afl_slot_cfg_t s;
    logic warp;
    s = bank.slot[l.quad.pass.slot];
    warp = s.ctrl.geo_mode inside {GEO_IPT, GEO_MESH};
    for (int lane = 0; lane < PPC; lane++) begin
      wide_pos_t x;
      wide_pos_t y;
      logic outside;
      x = WideW'(l.pos_x[lane]) + WideW'(32'h8000);
      y = WideW'(l.pos_y[lane]) + WideW'(32'h8000);
      outside = x < $signed(WideW'(s.src_rect.left)) || x >= $signed(WideW'(s.src_rect.right)) ||
          y < $signed(WideW'(s.src_rect.top)) || y >= $signed(WideW'(s.src_rect.bottom));
      fill_rule[lane] = (warp && l.invalid[lane]) || (s.ctrl.src_mask_fill && outside);
    end
  endfunction

  logic [PPC-1:0] fill_fifo_q[FillDepth];
  logic [FillPtrW-1:0] fill_head_q;
  logic [FillPtrW-1:0] fill_tail_q;
  logic fp_in;
  logic fp_out;

  assign fp_in  = fp_lanes_valid && fp_lanes_ready;
  assign fp_out = fp_taps_valid && fp_taps_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_head_q <= '0;
      fill_tail_q <= '0;
    end else begin
      if (fp_in) begin
        fill_fifo_q[fill_tail_q] <= fill_rule(fp_lanes, cfg_bank);
        fill_tail_q <= fill_tail_q + 1'b1;
      end
      if (fp_out) begin
        fill_head_q <= fill_head_q + 1'b1;
      end
    end
  end

  a_fill_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      fp_out |-> fill_head_q != fill_tail_q
      && fp_taps.fill == (fill_fifo_q[fill_head_q] & fp_taps.lanes));

  // Mesh reads
  localparam int unsigned Tags = 2 ** RD_TAG_W;

  logic [Tags-1:0] tag_out_q;
  logic mesh_take;

  assign mesh_take = mesh_req_valid && mesh_req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_out_q <= '0;
    end else begin
      if (mesh_take) begin
        tag_out_q[mesh_req_tag] <= 1'b1;
      end
      if (mesh_resp_valid && mesh_resp_last) begin
        tag_out_q[mesh_resp_tag] <= 1'b0;
      end
    end
  end

  a_mesh_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mesh_req_valid && !mesh_req_ready |=> mesh_req_valid && $stable(
      {mesh_req_addr, mesh_req_len, mesh_req_tag}
  ));

  a_mesh_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      mesh_req_valid |-> mesh_req_addr[4:0] == '0 && mesh_req_len < 8'd8
      && 13'(mesh_req_addr[11:0]) + 13'(32 * (32'(mesh_req_len) + 1)) <= 13'd4096);

  a_mesh_tag_unique :
  assert property (@(posedge clk) disable iff (!rst_n) mesh_take |-> !tag_out_q[mesh_req_tag]);

  a_mesh_resp_known :
  assert property (@(posedge clk) disable iff (!rst_n) mesh_resp_valid |-> tag_out_q[mesh_resp_tag]);

  c_mesh_wait :
  cover property (@(posedge clk) disable iff (!rst_n) mesh_req_valid && !mesh_req_ready);

  c_split :
  cover property (@(posedge clk) disable iff (!rst_n) fp_take && !rec.plan.part_last);

  c_pass_stall :
  cover property (@(posedge clk) disable iff (!rst_n) pass_valid && !pass_ready);

  c_item_stall :
  cover property (@(posedge clk) disable iff (!rst_n) item_valid && !item_ready);

  c_column_items :
  cover property (@(posedge clk) disable iff (!rst_n)
      item_take && item_quad.column && item_data.descend);

  c_source_switch :
  cover property (@(posedge clk) disable iff (!rst_n)
      merge_take && merge_end && !merge_strip ##1 merge_take && merge_strip);

  c_req_stall :
  cover property (@(posedge clk) disable iff (!rst_n) req_valid && !req_ready);

endmodule
