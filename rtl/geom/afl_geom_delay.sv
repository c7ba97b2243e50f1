// Delay line that moves with a pipeline's enable
module afl_geom_delay #(
    parameter type T = logic,
    parameter int unsigned DEPTH = 1
) (
    input  logic clk,
    input  logic enable,
    input  T     in,
    output T     out
);

  T stage_q[DEPTH];

  always_ff @(posedge clk) begin
    if (enable) begin
      stage_q[0] <= in;
      for (int stage = 1; stage < DEPTH; stage++) begin
        stage_q[stage] <= stage_q[stage-1];
      end
    end
  end

  assign out = stage_q[DEPTH-1];

endmodule
