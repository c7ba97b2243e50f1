// Assertions for afl_out_chroma
module afl_out_chroma_chk
  import afl_pkg::*;
  import afl_out_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  en,
    input logic                  sub_x,
    input logic                  in_valid,
    input logic [       PPC-1:0] in_lanes,
    input logic                  second_odd,
    input logic                  store_read,
    input logic                  store_write,
    input logic [ROW_QUAD_W-1:0] read_entry,
    input logic [ROW_QUAD_W-1:0] write_entry,
    // Only the upper lanes are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [       PPC-1:0] pair_valid
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Row store entries written by a first row and not yet read
  logic [ROW_QUADS-1:0] filled_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filled_q <= '0;
    end else begin
      if (store_write) begin
        filled_q[write_entry] <= 1'b1;
      end
      if (store_read && !(store_write && write_entry == read_entry)) begin
        filled_q[read_entry] <= 1'b0;
      end
    end
  end

  // Last lane of the quad before, which a pair may start on
  logic last_lane_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_lane_q <= 1'b0;
    end else if (en && in_valid) begin
      last_lane_q <= in_lanes[PPC-1];
    end
  end

  // The second row of a 4:2:0 pair finds its first row in the store
  a_store_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_read |-> filled_q[read_entry] || (store_write && write_entry == read_entry));

  // A pair closed by lane 0 started on the quad before
  a_pair_carried :
  assert property (@(posedge clk) disable iff (!rst_n)
      en && in_valid && sub_x && !second_odd && in_lanes[0] |-> last_lane_q);

  // One result per pair, in the lower half of the lanes
  a_pairs_low :
  assert property (@(posedge clk) disable iff (!rst_n)
      en && in_valid && sub_x |-> pair_valid[PPC-1:PPC/2] == '0);

  c_store_bypass :
  cover property (@(posedge clk) disable iff (!rst_n)
      store_read && store_write && write_entry == read_entry);

  c_pair_carried :
  cover property (@(posedge clk) disable iff (!rst_n)
      en && in_valid && sub_x && !second_odd && in_lanes[0]);

endmodule
