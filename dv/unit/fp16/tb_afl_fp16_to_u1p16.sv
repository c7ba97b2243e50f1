// Unit test of afl_fp16_to_u1p16, every FP16 code against the real-valued model
module tb_afl_fp16_to_u1p16;
  import afl_fp16_pkg::*;
  import afl_fp16_model_pkg::*;

  localparam int unsigned Latency = TO_U1P16_LATENCY;
  localparam int unsigned Operands = 65536;

  logic clk;
  logic en;
  logic [15:0] value;
  logic [16:0] factor;
  logic [16:0] expected[$];
  int errors;
  int checked;

  afl_fp16_to_u1p16 u_dut (
      .clk   (clk),
      .en    (en),
      .value (value),
      .factor(factor)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Compare once the pipeline has been enabled Latency times
  always @(posedge clk) begin
    if (en) begin
      expected.push_back(17'(to_u1p16(value)));
      if (expected.size() > Latency) begin
        void'(expected.pop_front());
      end
    end
  end

  always @(negedge clk) begin
    if (expected.size() == Latency) begin
      checked++;
      if (factor !== expected[0]) begin
        errors++;
        if (errors < 10) begin
          $error("afl_fp16_to_u1p16: got %h, expected %h", factor, expected[0]);
        end
      end
    end
  end

  initial begin
    errors = 0;
    checked = 0;
    en = 1'b0;
    for (int n = 0; n < Operands + Latency; n++) begin
      @(negedge clk);
      en = 1'b1;
      value = 16'(n);
      @(posedge clk);
      while ($urandom_range(
          0, 7
      ) == 0) begin
        @(negedge clk);
        en = 1'b0;
        @(posedge clk);
      end
    end
    @(negedge clk);
    en = 1'b0;
    if (errors != 0) begin
      $fatal(1, "tb_afl_fp16_to_u1p16: %0d errors", errors);
    end
    $display("to_u1p16: %0d results checked", checked);
    $display("PASS");
    $finish;
  end

endmodule
