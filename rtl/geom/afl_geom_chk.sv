// Assertions for afl_geom
module afl_geom_chk
  import afl_pkg::*;
  import afl_src_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        pass_valid,
    input logic        pass_ready,
    input afl_pass_t   pass_data,
    input logic        req_valid,
    input logic        req_ready,
    input afl_fp_req_t req_data,
    input logic        mesh_req_valid
);

  localparam int unsigned Depth = 32;
  localparam int unsigned PtrW = $clog2(Depth);

  afl_src_rec_t rec;
  afl_quad_t quad;
  logic pass_take;
  logic req_take;

  assign rec = afl_src_rec_t'(req_data.rec);
  assign quad = dest_unpack(rec.dest);
  assign pass_take = pass_valid && pass_ready;
  assign req_take = req_valid && req_ready;

  // Lanes that lie inside the tile box
  function automatic logic [PPC-1:0] lanes_in_box(input afl_quad_t q);
    for (int lane = 0; lane < PPC; lane++) begin
      afl_coord_t x;
      x = q.x + COORD_W'(lane);
      lanes_in_box[lane] = x >= q.tile_box.x0 && x < q.tile_box.x1;
    end
  endfunction

  // Passes accepted and not yet ended, in order
  afl_pass_t passes_q[Depth];
  logic [PtrW-1:0] head_q;
  logic [PtrW-1:0] tail_q;
  logic [PtrW:0] count_q;
  afl_pass_t head;
  logic head_match;

  assign head = passes_q[head_q];
  assign head_match = count_q != 0 && quad.slot == head.slot && quad.tile_x == head.tile_x
      && quad.tile_y == head.tile_y && quad.tile_box == head.tile_box
      && quad.background == head.background && quad.tile_first == head.first
      && quad.tile_last == head.last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (pass_take) begin
        passes_q[tail_q] <= pass_data;
        tail_q <= tail_q + 1'b1;
      end
      if (req_take && quad.pass_end) begin
        head_q <= head_q + 1'b1;
      end
      count_q <= count_q + (PtrW + 1)'(pass_take) - (PtrW + 1)'(req_take && quad.pass_end);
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
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> quad.x[PPC_W-1:0] == '0);

  a_in_tile :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid |-> quad.y >= quad.tile_box.y0 && quad.y < quad.tile_box.y1
      && quad.x + COORD_W'(PPC) > quad.tile_box.x0 && quad.x < quad.tile_box.x1
      && (quad.lanes & ~lanes_in_box(
      quad
  )) == '0);

  a_fill_in_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid |-> (quad.fill & ~quad.lanes) == '0);

  a_background :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && quad.background |-> req_data.nofetch && quad.lanes == '0 && quad.pass_end);

  a_fetch_needs_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_data.nofetch |-> (quad.lanes & ~quad.fill) != '0);

  // Order: every item belongs to the oldest open pass, which pass_end closes
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) req_take |-> head_match);

  a_pass_room :
  assert property (@(posedge clk) disable iff (!rst_n) pass_take |-> count_q < (PtrW + 1)'(Depth));

  a_mesh_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !mesh_req_valid);

  c_pass_stall :
  cover property (@(posedge clk) disable iff (!rst_n) pass_valid && !pass_ready);

  c_req_stall :
  cover property (@(posedge clk) disable iff (!rst_n) req_valid && !req_ready);

endmodule
