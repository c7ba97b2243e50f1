// Fixed-point colour matrix synthesized alone, at the widest component
module afl_syn_mat34_fixed (
    input  logic                                              clk,
    input  logic                                              en,
    input  logic                                              enable,
    input  afl_pkg::afl_mat34_t                               matrix,
    input  logic                [2:0][afl_color_pkg::P_W-1:0] in_value,
    output logic                [2:0][afl_color_pkg::P_W-1:0] out_value
);

  afl_mat34_fixed #(
      .W(afl_color_pkg::P_W)
  ) u_matrix (
      .clk      (clk),
      .en       (en),
      .enable   (enable),
      .matrix   (matrix),
      .in_value (in_value),
      .out_value(out_value)
  );

endmodule
