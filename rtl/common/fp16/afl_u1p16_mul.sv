// Product of two U1.16 factors, (x y + 32768) >> 16
module afl_u1p16_mul (
    input  logic                              clk,
    input  logic                              en,
    input  logic [afl_fp16_pkg::FACTOR_W-1:0] x,
    input  logic [afl_fp16_pkg::FACTOR_W-1:0] y,
    output logic [afl_fp16_pkg::FACTOR_W-1:0] product
);
  import afl_fp16_pkg::*;

  localparam int unsigned ProductWidth = 2 * FACTOR_W;

  // Product bits 32 to 15. Both factors are at most 1.0, so bit 33 is zero
  // and the rounded product fits 17 bits.
  logic [FACTOR_W:0] upper_q;

  always_ff @(posedge clk) begin
    if (en) begin
      upper_q <= (FACTOR_W + 1)'((ProductWidth'(x) * ProductWidth'(y)) >> 15);
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      product <= upper_q[FACTOR_W:1] + FACTOR_W'(upper_q[0]);
    end
  end

endmodule
