// Assertions for afl_rsmp_strip_path
module afl_rsmp_strip_path_chk
  import afl_pkg::*;
  import afl_src_pkg::*;
  import afl_rsmp_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        coef_plan_valid,
    input strip_plan_t coef_plan,
    input logic        horiz_plan_ready,
    input logic        special_room,
    input logic        special_valid,
    input logic        beat_valid
);

  // Every beat finds its specials waiting
  a_special_ready :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> special_valid);

  // The FIFO holds as many plans as the horizontal stage can, so it never
  // stalls a plan that the stage would take
  a_special_no_stall :
  assert property (@(posedge clk) disable iff (!rst_n)
      coef_plan_valid && coef_plan.write && !special_room |-> !horiz_plan_ready);

  c_special_full :
  cover property (@(posedge clk) disable iff (!rst_n) coef_plan_valid && !special_room);

endmodule
