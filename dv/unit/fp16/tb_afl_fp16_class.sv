// Unit test of afl_fp16_class over every FP16 code
module tb_afl_fp16_class;
  import afl_fp16_model_pkg::*;

  logic [15:0] value;
  logic sign;
  logic is_zero;
  logic is_subnormal;
  logic is_inf;
  logic is_nan;
  int errors;

  afl_fp16_class u_dut (
      .value       (value),
      .sign        (sign),
      .is_zero     (is_zero),
      .is_subnormal(is_subnormal),
      .is_inf      (is_inf),
      .is_nan      (is_nan)
  );

  initial begin
    automatic real magnitude;
    errors = 0;
    for (int n = 0; n < 65536; n++) begin
      value = 16'(n);
      #1;
      magnitude = to_real({1'b0, value[14:0]});
      if (sign !== value[15]
          || is_zero !== (value[14:10] != 5'h1F && magnitude == 0.0)
          || is_subnormal !== (value[14:10] != 5'h1F && magnitude > 0.0 && magnitude < 2.0 ** -14)
          || is_inf !== afl_fp16_model_pkg::is_inf(
              value
          ) || is_nan !== afl_fp16_model_pkg::is_nan(
              value
          )) begin
        errors++;
        if (errors < 10) begin
          $error("class: %h gave sign %b zero %b sub %b inf %b nan %b", value, sign, is_zero,
                 is_subnormal, is_inf, is_nan);
        end
      end
    end
    if (errors != 0) begin
      $fatal(1, "tb_afl_fp16_class: %0d errors", errors);
    end
    $display("class: 65536 codes checked");
    $display("PASS");
    $finish;
  end

endmodule
