// Float colour matrices synthesized alone, the FP32 and the wide FP16 kind
module afl_syn_mat34_float (
    input  logic                            clk,
    input  logic                            en,
    input  logic                            enable,
    input  afl_pkg::afl_mat34_t             matrix,
    input  logic                [2:0][31:0] in_value,
    output logic                [2:0][31:0] out_fp32,
    output logic                [2:0][31:0] out_fp16
);

  afl_mat34_float #(
      .OUT_FP16  (1'b0),
      .WIDE_INPUT(1'b0)
  ) u_fp32 (
      .clk      (clk),
      .en       (en),
      .enable   (enable),
      .matrix   (matrix),
      .in_value (in_value),
      .out_value(out_fp32)
  );

  afl_mat34_float #(
      .OUT_FP16  (1'b1),
      .WIDE_INPUT(1'b1)
  ) u_fp16 (
      .clk      (clk),
      .en       (en),
      .enable   (enable),
      .matrix   (matrix),
      .in_value (in_value),
      .out_value(out_fp16)
  );

endmodule
