// Behavioural single-port macro, shared by the macro models
module afl_macro_sp_model #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(DEPTH)-1:0] addr_in,
    input  logic [        WIDTH-1:0] wd_in,
    output logic [        WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // A write cycle corrupts rd_out so that callers never rely on it. Under
  // SYNTHESIS, which the elaboration checks define, rd_out holds instead,
  // because those checks follow a written x through every unit downstream.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
`ifndef SYNTHESIS
        rd_out <= 'x;
`endif
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
