// Assertions for afl_tnr
module afl_tnr_chk
  import afl_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         enable,
    input logic         tap_valid,
    input logic         tap_ready,
    input afl_tnr_tap_t tap_data,
    input logic         prev_req_valid,
    input logic         alpha_req_valid,
    input logic         apron_req_valid,
    input logic         tnr_seg_valid,
    input logic         alpha_seg_valid
);

  a_tap_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      tap_valid && !tap_ready |=> tap_valid && $stable(
      tap_data
  ));

  // Nothing moves while TNR is disabled
  a_no_tap_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |-> !tap_valid);

  a_no_request_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      !enable |-> !prev_req_valid && !alpha_req_valid && !apron_req_valid
      && !tnr_seg_valid && !alpha_seg_valid);

endmodule
