// Unit test of the FP16 package's special-value functions: every FP16 code, FP32 codes at every exponent
module tb_afl_fp16_special_fns;
  import afl_fp16_pkg::*;

  int errors;
  int checked;

  task automatic check_fp32(input logic [31:0] value);
    bit want_nan;
    bit want_inf;
    want_nan = value[30:23] == 8'hFF && value[22:0] != 0;
    want_inf = value[30:23] == 8'hFF && value[22:0] == 0;
    checked++;
    if (fp32_is_nan(value[30:0]) !== want_nan || fp32_is_inf(value[30:0]) !== want_inf) begin
      errors++;
      if (errors < 10) begin
        $error("fp32 %h: nan %b inf %b", value, fp32_is_nan(value[30:0]), fp32_is_inf(value[30:0]));
      end
    end
  endtask

  initial begin
    errors  = 0;
    checked = 0;

    for (int n = 0; n < 65536; n++) begin
      logic [15:0] value;
      bit want_nan;
      bit want_inf;
      value = 16'(n);
      want_nan = afl_fp16_model_pkg::is_nan(value);
      want_inf = afl_fp16_model_pkg::is_inf(value);
      checked++;
      if (fp16_is_nan(value[14:0]) !== want_nan || fp16_is_inf(value[14:0]) !== want_inf) begin
        errors++;
        if (errors < 10) begin
          $error("fp16 %h: nan %b inf %b, expected %b %b", value, fp16_is_nan(value[14:0]),
                 fp16_is_inf(value[14:0]), want_nan, want_inf);
        end
      end
    end

    // FP32: each sign and exponent with the mantissa ends, one-hot and random mantissas
    for (int s = 0; s < 2; s++) begin
      for (int e = 0; e < 256; e++) begin
        check_fp32({1'(s), 8'(e), 23'd0});
        check_fp32({1'(s), 8'(e), 23'h7FFFFF});
        for (int b = 0; b < 23; b++) begin
          check_fp32({1'(s), 8'(e), 23'(1) << b});
        end
        for (int k = 0; k < 16; k++) begin
          check_fp32({1'(s), 8'(e), 23'($urandom())});
        end
      end
    end

    if (errors != 0) begin
      $fatal(1, "tb_afl_fp16_special_fns: %0d errors", errors);
    end
    $display("special functions: %0d codes checked", checked);
    $display("PASS");
    $finish;
  end

endmodule
