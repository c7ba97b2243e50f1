// Assertions for afl_tnr
module afl_tnr_chk
  import afl_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              enable,
    input logic                              job_start,
    input logic                              job_active,
    input afl_tnr_pkg::tnr_settings_t        settings,
    input logic                              job_active_in,
    input logic                              response_in,
    input logic                              edge_idle,
    input logic                              open_take,
    input logic                              hood_valid,
    input logic                              tap_valid,
    input logic                              tap_ready,
    input afl_tnr_tap_t                      tap_data,
    input logic                              prev_req_valid,
    input logic                              alpha_req_valid,
    input logic                              apron_req_valid,
    input logic                              tnr_seg_valid,
    input logic                              alpha_seg_valid,
    input logic                              result_valid,
    // Only the alpha of a result is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input afl_tnr_pkg::tnr_result_t          result,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       [ 5:0] fifo_count,
    input logic                       [ 6:0] in_flight,
    input logic                       [31:0] received_count,
    input logic                       [31:0] walk_done,
    input logic                       [31:0] open_count
);

  localparam int unsigned FifoDepth = 32;

  // The registered settings hold still from the registered job start to the
  // job's end, and no quad reaches the core in the clock of a job start,
  // when the core's lane copies of the settings still hold the last job's
  a_settings_stable :
  assert property (@(posedge clk) disable iff (!rst_n) job_active && !job_start |-> $stable(
      settings
  ));

  a_no_quad_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> !hood_valid);

  // The registered job_active falls a clock after the port's. Between jobs
  // nothing may wait in the edge registers, arrive at the read clients or
  // open a tile, so that no read of the last job reaches the next one.
  a_quiet_between_jobs :
  assert property (@(posedge clk) disable iff (!rst_n)
      !job_active_in |-> edge_idle && !response_in && !open_take);

  a_tap_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      tap_valid && !tap_ready |=> tap_valid && $stable(
      tap_data
  ));

  // The intake walks row quads. The drain sends column quads only for an
  // output transpose, which the job check refuses with TNR on.
  a_tap_row_quads :
  assert property (@(posedge clk) disable iff (!rst_n) tap_valid |-> !tap_data.pos.column);

  // Nothing moves while TNR is disabled
  a_no_tap_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |-> !tap_valid);

  a_no_request_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      !enable |-> !prev_req_valid && !alpha_req_valid && !apron_req_valid
      && !tnr_seg_valid && !alpha_seg_valid);

  // The walker's credit keeps the result FIFO from overflowing
  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(fifo_count) + 32'(in_flight) <= FifoDepth);

  // Tile order: opened, then received, then walked; three fetch slots and
  // two current-frame slots
  a_tile_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_done <= received_count && received_count <= open_count
      && open_count <= walk_done + 32'd3 && received_count <= walk_done + 32'd2);

  // Smoothing, the recovery term and the clamps never lift alpha past 1.0
  a_alpha_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid |-> result.alpha[0] <= 16'd1024 && result.alpha[1] <= 16'd1024
      && result.alpha[2] <= 16'd1024 && result.alpha[3] <= 16'd1024);

  // Every result has been counted in flight
  a_result_counted :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> in_flight != '0);

endmodule
