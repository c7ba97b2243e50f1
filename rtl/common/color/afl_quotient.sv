// Pipelined quotient floor(65536 a / b) for the tone map's ratio modes
//
// One quotient bit is settled per stage by a compare and subtract on a
// remainder below 2b, so the result is exact without a divide operator and
// without the error analysis of a reciprocal. Quotients of 2^17 and more
// saturate to 131071; b = 0 gives 0 and is the caller's to handle.
module afl_quotient #(
    parameter int unsigned W = 24
) (
    input  logic         clk,
    input  logic         en,
    input  logic [W-1:0] dividend,
    input  logic [W-1:0] divisor,
    output logic [ 16:0] quotient
);

  localparam int unsigned Bits = 17;

  // Stage 0: saturation
  logic [W:0] remainder_q[Bits+1];
  logic [W-1:0] divisor_q[Bits+1];
  logic [Bits-1:0] bits_q[Bits+1];
  logic saturate_q[Bits+1];

  always_ff @(posedge clk) begin
    if (en) begin
      remainder_q[0] <= {1'b0, dividend};
      divisor_q[0] <= divisor;
      bits_q[0] <= '0;
      saturate_q[0] <= divisor != '0 && {1'b0, dividend} >= {divisor, 1'b0};
    end
  end

  // One bit per stage, most significant first
  for (genvar s = 0; s < Bits; s++) begin : g_step
    logic [W+1:0] trial;
    logic [  W:0] shifted;

    assign shifted = s == 0 ? remainder_q[s] : {remainder_q[s][W-1:0], 1'b0};
    assign trial   = {1'b0, shifted} - {2'b0, divisor_q[s]};

    always_ff @(posedge clk) begin
      if (en) begin
        remainder_q[s+1] <= trial[W+1] ? shifted : trial[W:0];
        bits_q[s+1] <= {bits_q[s][Bits-2:0], !trial[W+1]};
        divisor_q[s+1] <= divisor_q[s];
        saturate_q[s+1] <= saturate_q[s];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      quotient <= saturate_q[Bits] || divisor_q[Bits] == '0 ? (divisor_q[Bits] == '0 ? '0 : '1) :
          bits_q[Bits];
    end
  end

endmodule
