// Partial product of a split multiply. Every product of the colour matrices,
// curves and filters that is wider than 16 x 18 bits is built from these, with
// the partial products registered before they are summed. Synthesis keeps the
// module whole, so the equivalence check can prove it alone and take it as a
// black box in the unit's proof.
module afl_mul #(
    parameter int unsigned A_WIDTH  = 16,
    parameter int unsigned B_WIDTH  = 16,
    parameter bit          A_SIGNED = 1'b0,
    parameter bit          B_SIGNED = 1'b0
) (
    input  logic [        A_WIDTH-1:0] a,
    input  logic [        B_WIDTH-1:0] b,
    output logic [A_WIDTH+B_WIDTH-1:0] product
);

  localparam int unsigned ProductWidth = A_WIDTH + B_WIDTH;

  // Operands widened by one sign or zero bit, so one signed multiply serves
  // every mix of signed and unsigned operands
  logic signed [A_WIDTH:0] a_ext;
  logic signed [B_WIDTH:0] b_ext;
  // The two top bits only repeat the sign
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [ProductWidth+1:0] full;
  /* verilator lint_on UNUSEDSIGNAL */

  assign a_ext = {A_SIGNED & a[A_WIDTH-1], a};
  assign b_ext = {B_SIGNED & b[B_WIDTH-1], b};
  assign full = a_ext * b_ext;
  assign product = full[ProductWidth-1:0];

endmodule
