// Assertions for afl_out_color
module afl_out_color_chk
  import afl_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input afl_out_cfg_t out_cfg,
    input logic         tap_on,
    input logic         drain_valid,
    input logic         drain_ready,
    input afl_drain_t   drain_data,
    input logic         seg_valid,
    input logic         seg_ready,
    input afl_wr_seg_t  seg_data,
    input logic         tap_valid,
    input logic         tap_ready,
    input afl_tnr_tap_t tap_data,
    input logic         tile_drained
);

  // An output byte belongs to a pixel, or to the even pixel of a chroma
  // pair, whose composition position lies in the target and sub-frame
  function automatic logic byte_inside(input afl_out_cfg_t c, input logic [ADDR_W-1:0] addr);
    afl_out_pkg::afl_out_fmt_t fmt;
    int unsigned planes;
    logic [15:0] last_x;
    logic [15:0] last_y;
    last_x = c.ctrl.transpose ? c.img_height : c.img_width;
    last_y = c.ctrl.transpose ? c.img_width : c.img_height;
    fmt = afl_out_pkg::out_format(c.fmt.pixel_format);
    planes = !fmt.yuv ? 1 : fmt.planar ? 3 : 2;
    for (int unsigned p = 0; p < planes; p++) begin
      longint unsigned base;
      longint unsigned offset;
      longint unsigned pitch;
      longint unsigned columns;
      longint unsigned rows;
      longint unsigned ox;
      longint unsigned oy;
      longint unsigned x;
      longint unsigned y;
      logic sub_x;
      logic sub_y;
      logic in_box;

      base = longint'(c.plane_addr[p][ADDR_W-1:0]);
      pitch = longint'(c.plane_pitch[p]);
      sub_x = p > 0 && fmt.sub_x;
      sub_y = p > 0 && fmt.sub_y;
      columns = (longint'(last_x) + (sub_x ? 2 : 1)) >> sub_x;
      rows = (longint'(last_y) + (sub_y ? 2 : 1)) >> sub_y;
      if (longint'(addr) < base || pitch == 0) begin
        continue;
      end
      offset = longint'(addr) - base;
      oy = offset / pitch;
      ox = (offset % pitch) >> (p == 0 ? fmt.luma_bytes_log2 : fmt.chroma_bytes_log2);
      if (ox >= columns || oy >= rows) begin
        continue;
      end
      ox = ox << sub_x;
      oy = oy << sub_y;
      if (c.ctrl.flip_x) begin
        ox = longint'(last_x) - ox;
      end
      if (c.ctrl.flip_y) begin
        oy = longint'(last_y) - oy;
      end
      x = c.ctrl.transpose ? oy : ox;
      y = c.ctrl.transpose ? ox : oy;
      in_box = x >= longint'(c.target.left) && x < longint'(c.target.right)
          && y >= longint'(c.target.top) && y < longint'(c.target.bottom);
      if (c.ctrl.subframe_en) begin
        in_box = in_box && x >= longint'(c.subframe.left) && x < longint'(c.subframe.right)
            && y >= longint'(c.subframe.top) && y < longint'(c.subframe.bottom);
      end
      if (in_box) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic strobes_inside(input afl_out_cfg_t c, input afl_wr_seg_t s);
    for (int b = 0; b < WORD_BYTES; b++) begin
      if (s.strb[b] && !byte_inside(c, s.addr + ADDR_W'(b))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Tiles received and not yet drained
  int unsigned tiles_open_q;
  logic tile_in;

  assign tile_in = drain_valid && drain_ready && drain_data.pos.tile_end;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tiles_open_q <= 0;
    end else begin
      tiles_open_q <= tiles_open_q + (tile_in ? 1 : 0) - (tile_drained ? 1 : 0);
    end
  end

  // Handshakes
  a_drain_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_valid && !drain_ready |=> drain_valid && $stable(
      drain_data
  ));

  a_seg_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_valid && !seg_ready |=> seg_valid && $stable(
      seg_data
  ));

  a_tap_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      tap_valid && !tap_ready |=> tap_valid && $stable(
      tap_data
  ));

  // Segments
  a_seg_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_valid |-> seg_data.addr[4:0] == '0 && seg_data.strb != '0 && !seg_data.fence);

  a_seg_in_target :
  assert property (@(posedge clk) disable iff (!rst_n) seg_valid |-> strobes_inside(
      out_cfg, seg_data
  ));

  a_no_write_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) seg_valid |-> !out_cfg.ctrl.wr_disable);

  // YUV quads run along memory rows, which chroma pairs rely on
  a_yuv_runs :
  assert property (@(posedge clk) disable iff (!rst_n) drain_valid && afl_out_pkg::out_format(
      out_cfg.fmt.pixel_format
  ).yuv |-> drain_data.pos.column == out_cfg.ctrl.transpose);

  // Tap only with TNR on
  a_tap_off :
  assert property (@(posedge clk) disable iff (!rst_n) tap_valid |-> tap_on);

  // One drained pulse per tile
  a_drained_per_tile :
  assert property (@(posedge clk) disable iff (!rst_n) tile_drained |-> tiles_open_q != 0);

  c_drained :
  cover property (@(posedge clk) disable iff (!rst_n) tile_drained);

  c_seg_stall :
  cover property (@(posedge clk) disable iff (!rst_n) seg_valid && !seg_ready);

endmodule
