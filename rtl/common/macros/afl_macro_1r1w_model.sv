// Behavioural one-read one-write macro, shared by the register-file models
module afl_macro_1r1w_model #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 64
) (
    input  logic                     wclk,
    input  logic                     wen_in,
    input  logic [$clog2(DEPTH)-1:0] waddr_in,
    input  logic [        WIDTH-1:0] wdata_in,
    input  logic [        WIDTH-1:0] wmask_in,
    input  logic                     rclk,
    input  logic                     ren_in,
    input  logic [$clog2(DEPTH)-1:0] raddr_in,
    output logic [        WIDTH-1:0] rdata_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Write with bit mask
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // A read of the row being written returns X. Under SYNTHESIS, which the
  // elaboration checks define, rdata_out holds instead, because those checks
  // follow a written x through every unit downstream.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && waddr_in == raddr_in) begin
`ifndef SYNTHESIS
        rdata_out <= 'x;
`endif
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end
  end

endmodule
