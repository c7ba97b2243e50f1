// Assertions for afl_unpack_cups
module afl_unpack_cups_chk
  import afl_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         in_valid,
    input logic         in_ready,
    input afl_fp_data_t in_data,
    input logic         out_valid,
    input logic         out_ready,
    input afl_fp_comp_t out_data
);

  localparam int unsigned Depth = 32;
  localparam int unsigned PtrW = $clog2(Depth);

  typedef struct packed {
    logic                nofetch;
    logic [SLOT_W-1:0]   slot;
    logic [PLANE_W-1:0]  plane;
    logic [FP_REC_W-1:0] rec;
  } tag_t;

  logic in_take;
  logic in_item;
  logic out_take;
  tag_t in_tag;
  tag_t out_tag;

  assign in_take  = in_valid && in_ready;
  // Chroma window reads fill a kept window and leave no item
  assign in_item  = in_take && in_data.plane == '0;
  assign out_take = out_valid && out_ready;
  assign in_tag   = '{in_data.nofetch, in_data.slot, in_data.plane, in_data.rec};
  assign out_tag  = '{out_data.nofetch, out_data.slot, out_data.plane, out_data.rec};

  // Items inside the unit, in order
  tag_t tags_q[Depth];
  logic [PtrW-1:0] head_q;
  logic [PtrW-1:0] tail_q;
  logic [PtrW:0] count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (in_item) begin
        tags_q[tail_q] <= in_tag;
        tail_q <= tail_q + 1'b1;
      end
      if (out_take) begin
        head_q <= head_q + 1'b1;
      end
      count_q <= count_q + (PtrW + 1)'(in_item) - (PtrW + 1)'(out_take);
    end
  end

  // Handshakes
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_ready |=> in_valid && $stable(
      in_data
  ));

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid));

  // Order and records
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_take |-> count_q != 0 && out_tag == tags_q[head_q]);

  a_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_item |-> count_q < (PtrW + 1)'(Depth));

  // A strip segment's band lies in the footprint
  afl_src_pkg::afl_strip_rec_t in_strip;
  afl_src_pkg::afl_strip_rec_t out_strip;

  assign in_strip  = afl_src_pkg::afl_strip_rec_t'(in_data.rec);
  assign out_strip = afl_src_pkg::afl_strip_rec_t'(out_data.rec);

  a_strip_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_item && in_strip.strip && !in_data.nofetch |-> in_strip.seg.take
      && in_strip.seg.band_rows != '0 && 32'(in_strip.seg.band_rows) <= FP_ROWS
      && in_strip.seg.cols != '0 && 32'(in_strip.seg.cols) <= FP_COLS);

  // Only strip segments carry their specials on
  a_special_strip_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && (!out_strip.strip || out_data.nofetch) |-> out_data.special == '0);

  c_strip_special :
  cover property (@(posedge clk) disable iff (!rst_n) out_take && out_data.special != '0);

  c_strip_segment :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_item && in_strip.strip && !in_data.nofetch);

  c_strip_nofetch :
  cover property (@(posedge clk) disable iff (!rst_n) in_item && in_strip.strip && in_data.nofetch);

  c_out_stall :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready);

endmodule
