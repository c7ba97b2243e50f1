// One input-color stage around its arithmetic: the item's record and values
// wait beside the arithmetic, and the last register takes either the
// computed color or the values that came in, by the item's stage enable.
module afl_in_color_stage #(
    parameter int unsigned SIDE_W  = 8,
    parameter int unsigned LATENCY = 1,
    parameter bit          ALPHA   = 1'b0  // the arithmetic also gives alpha
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               en,
    input  logic                               in_valid,
    input  logic [      SIDE_W-1:0]            in_side,
    input  logic [afl_pkg::PPC-1:0][3:0][31:0] in_value,
    input  logic                               in_enable,
    // Arithmetic result, LATENCY clocks after the input
    input  logic [afl_pkg::PPC-1:0][3:0][31:0] computed,
    output logic                               pre_valid,
    output logic [      SIDE_W-1:0]            pre_side,
    output logic                               pre_enable,
    output logic [afl_pkg::PPC-1:0][3:0][31:0] pre_value,
    output logic                               out_valid,
    output logic [      SIDE_W-1:0]            out_side,
    output logic [afl_pkg::PPC-1:0][3:0][31:0] out_value
);
  import afl_pkg::PPC;

  localparam int unsigned ValueW = PPC * 4 * 32;

  afl_in_color_delay #(
      .WIDTH  (SIDE_W + 1 + ValueW),
      .LATENCY(LATENCY)
  ) u_wait (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (en),
      .in_valid (in_valid),
      .in_data  ({in_side, in_enable, in_value}),
      .out_valid(pre_valid),
      .out_data ({pre_side, pre_enable, pre_value})
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (en) begin
      out_valid <= pre_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      out_side <= pre_side;
      for (int lane = 0; lane < PPC; lane++) begin
        out_value[lane][3] <= ALPHA && pre_enable ? computed[lane][3] : pre_value[lane][3];
        for (int c = 0; c < 3; c++) begin
          out_value[lane][c] <= pre_enable ? computed[lane][c] : pre_value[lane][c];
        end
      end
    end
  end

endmodule
