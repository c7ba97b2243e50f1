// Data delay line whose flop stages advance together on enable
module afl_delay #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned DEPTH = 1
) (
    input  logic             clk,
    input  logic             enable,
    input  logic [WIDTH-1:0] in_data,
    output logic [WIDTH-1:0] out_data
);

  logic [WIDTH-1:0] stage_q[DEPTH];

  always_ff @(posedge clk) begin
    if (enable) begin
      stage_q[0] <= in_data;
      for (int stage = 1; stage < DEPTH; stage++) begin
        stage_q[stage] <= stage_q[stage-1];
      end
    end
  end

  assign out_data = stage_q[DEPTH-1];

endmodule
