// Assertions for afl_fifo
module afl_fifo_chk #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 8
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       in_valid,
    input logic                       in_ready,
    input logic                       out_valid,
    input logic                       out_ready,
    input logic [          WIDTH-1:0] out_data,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int CountWidth = $clog2(DEPTH + 1);

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Capacity
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CountWidth'(DEPTH));

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready |-> count != CountWidth'(DEPTH));

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> count != '0);

  // Count follows pushes and pops
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 count == $past(
      count
  ) + CountWidth'($past(
      push
  )) - CountWidth'($past(
      pop
  )));

  // Output held under backpressure
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) count == CountWidth'(DEPTH));

  c_push_and_pop :
  cover property (@(posedge clk) disable iff (!rst_n) push && pop);

endmodule
