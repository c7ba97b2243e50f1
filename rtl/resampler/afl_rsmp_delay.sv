// Pipeline delay line that advances with the resampler
module afl_rsmp_delay #(
    parameter int unsigned WIDTH  = 1,
    parameter int unsigned STAGES = 1
) (
    input  logic             clk,
    input  logic             enable,
    input  logic [WIDTH-1:0] in,
    output logic [WIDTH-1:0] out
);

  logic [WIDTH-1:0] stage_q[STAGES];

  always_ff @(posedge clk) begin
    if (enable) begin
      stage_q[0] <= in;
      for (int k = 1; k < STAGES; k++) begin
        stage_q[k] <= stage_q[k-1];
      end
    end
  end

  assign out = stage_q[STAGES-1];

endmodule
