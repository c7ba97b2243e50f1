// Assertions for afl_tile_sched
module afl_tile_sched_chk
  import afl_pkg::*;
#(
    parameter int unsigned CREDIT_W = 4
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     pass_valid,
    input logic                     pass_ready,
    input afl_pass_t                pass,
    input logic                     emit,
    input logic                     pass_retired,
    input logic      [CREDIT_W-1:0] credits,
    input logic                     job_start
);

  logic in_tile_q;
  logic [SLOT_W-1:0] last_slot_q;
  afl_coord_t tile_x_q;
  afl_coord_t tile_y_q;
  logic handshake;

  assign handshake = pass_valid && pass_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_tile_q <= 1'b0;
    end else if (handshake) begin
      in_tile_q   <= !pass.last;
      last_slot_q <= pass.slot;
      tile_x_q    <= pass.tile_x;
      tile_y_q    <= pass.tile_y;
    end
  end

  // Stream
  a_pass_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_valid && !pass_ready |=> pass_valid && $stable(
      pass
  ));

  // Tile framing and slot order
  a_first_flag :
  assert property (@(posedge clk) disable iff (!rst_n) handshake |-> pass.first == !in_tile_q);

  a_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      handshake && in_tile_q |-> pass.slot > last_slot_q && pass.tile_x == tile_x_q &&
      pass.tile_y == tile_y_q && !pass.background);

  a_background_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      handshake && pass.background |-> pass.first && pass.last);

  a_pass_inside_tile :
  assert property (@(posedge clk) disable iff (!rst_n)
      handshake |-> pass.pass_box.x0 >= pass.tile_box.x0 && pass.pass_box.x1 <= pass.tile_box.x1 &&
      pass.pass_box.y0 >= pass.tile_box.y0 && pass.pass_box.y1 <= pass.tile_box.y1 &&
      pass.pass_box.x0 < pass.pass_box.x1 && pass.pass_box.y0 < pass.pass_box.y1);

  // Credits
  a_credit_floor :
  assert property (@(posedge clk) disable iff (!rst_n) emit |-> credits != '0);

  a_credit_ceiling :
  assert property (@(posedge clk) disable iff (!rst_n)
      credits <= CREDIT_W'(PASS_CREDITS) &&
      !(credits == CREDIT_W'(PASS_CREDITS) && pass_retired && !emit));

  c_job_start :
  cover property (@(posedge clk) disable iff (!rst_n) job_start);

endmodule
