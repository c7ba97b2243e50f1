// Assertions for afl_rsmp_strip
module afl_rsmp_strip_chk
  import afl_pkg::*;
  import afl_src_pkg::*;
  import afl_rsmp_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           beat_valid,
    input logic                           beat_ready,
    input strip_beat_t                    beat,
    input logic                           item_valid,
    input logic                           item_ready,
    input strip_item_t                    item,
    input logic                           quad_valid,
    input logic                           quad_ready,
    input afl_src_quad_t                  quad,
    input strip_count_t                   held,
    input logic                           issue,
    input strip_item_t                    head_q,
    input strip_row_t     [LONG_TAPS-1:0] tap_row_q,
    input strip_row_t                     released_q,
    input logic                           head_valid_q,
    input logic                           rows_in,
    input logic                           beat_s_valid,
    input logic                           beat_s_ready,
    input logic                           band_done,
    input strip_count_t                   written_q,
    input strip_count_t                   pass_base_q,
    input logic                           enable,
    input logic                           stage_2,
    input strip_item_t                    item_2,
    input logic           [      PPC-1:0] live_2,
    input afl_fp16_warn_t [      PPC-1:0] special_2,
    input afl_fp16_warn_t                 warn
);

  localparam int unsigned Ends = STRIP_ROWS + 1;

  strip_row_t lowest_row;

  assign lowest_row = head_q.descend ? tap_row_q[head_q.span] : tap_row_q[0];

  // Handshakes
  a_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && !beat_ready |=> beat_valid && $stable(
      beat
  ));
  a_item_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_valid && !item_ready |=> item_valid && $stable(
      item
  ));
  a_quad_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      quad_valid && !quad_ready |=> quad_valid && $stable(
      quad
  ));

  // Beats name a row of a band of one to five rows
  a_band_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> beat.band_rows != '0 && beat.band_rows <= STRIP_BAND_W'(STRIP_BAND_ROWS)
          && beat.band_row < beat.band_rows);

  // The ring never holds more rows than it has, nor hands back a row not written
  a_ring_held :
  assert property (@(posedge clk) disable iff (!rst_n) held <= STRIP_COUNT_W'(STRIP_ROWS));

  // A quad never reads a row that was handed back
  a_rows_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && !head_q.nofetch |-> lowest_row >= released_q);

  // A quad that waits for rows while the band it waits for has no room can
  // never move again. Bands must keep to 13 - N rows for N taps.
  a_no_deadlock :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(head_valid_q && !rows_in && beat_s_valid && !beat_s_ready));

  // Spans are those of 1, 2, 5 and 10 taps
  a_span :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_valid |-> item.span == STRIP_TAP_W'(0) || item.span == STRIP_TAP_W'(1) || item.span == STRIP_TAP_W'(4)
          || item.span == STRIP_TAP_W'(9));

  // Bands never cross a pass boundary: the count where a pass ends is where
  // a band ended. At a pass's last quad that count is at most twelve rows
  // behind the rows written, so the last thirteen band ends hold it.
  strip_count_t [Ends-2:0] band_end_q;
  strip_count_t pass_end;
  logic pass_end_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      band_end_q <= '0;
    end else if (band_done) begin
      band_end_q <= {band_end_q[Ends-3:0], written_q};
    end
  end

  always_comb begin
    pass_end = pass_base_q + STRIP_COUNT_W'(head_q.rows);
    pass_end_seen = written_q == pass_end;
    for (int index = 0; index < Ends - 1; index++) begin
      if (band_end_q[index] == pass_end) begin
        pass_end_seen = 1'b1;
      end
    end
  end

  // A warning comes only from an FP16 quad with a covered, unfilled lane
  // whose taps read a special
  logic [PPC-1:0] special_lanes_2;

  always_comb begin
    for (int lane = 0; lane < PPC; lane++) begin
      special_lanes_2[lane] = special_2[lane] != '0;
    end
  end

  a_warn_live :
  assert property (@(posedge clk) disable iff (!rst_n) warn != '0 |-> $past(
      enable && stage_2 && !item_2.nofetch && item_2.fp16 && (live_2 & special_lanes_2) != '0
  ));

  a_warn_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(warn));

  c_special_unread :
  cover property (@(posedge clk) disable iff (!rst_n)
      enable && stage_2 && !item_2.nofetch && special_lanes_2 != '0
      && (live_2 & special_lanes_2) == '0);

  c_warn :
  cover property (@(posedge clk) disable iff (!rst_n) warn != '0);

  a_pass_rows :
  assert property (@(posedge clk) disable iff (!rst_n) issue && head_q.pass_last |-> pass_end_seen);

endmodule
