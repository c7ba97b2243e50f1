// Unit test of afl_fp16_from_u1p16, every factor 0 to 65536 against the exact model
module tb_afl_fp16_from_u1p16;
  import afl_fp16_pkg::*;
  import afl_fp16_model_pkg::*;

  localparam int unsigned Latency = FROM_U1P16_LATENCY;
  localparam int unsigned Operands = 65537;

  logic clk;
  logic en;
  logic [16:0] factor;
  logic [15:0] value;
  logic [15:0] expected[$];
  int errors;
  int checked;

  afl_fp16_from_u1p16 u_dut (
      .clk   (clk),
      .en    (en),
      .factor(factor),
      .value (value)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Compare once the pipeline has been enabled Latency times
  always @(posedge clk) begin
    if (en) begin
      expected.push_back(16'(from_u1p16(factor)));
      if (expected.size() > Latency) begin
        void'(expected.pop_front());
      end
    end
  end

  always @(negedge clk) begin
    if (expected.size() == Latency) begin
      checked++;
      if (value !== expected[0]) begin
        errors++;
        if (errors < 10) begin
          $error("afl_fp16_from_u1p16: got %h, expected %h", value, expected[0]);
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
      factor = n <= 65536 ? 17'(n) : 17'($urandom_range(0, 65536));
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
      $fatal(1, "tb_afl_fp16_from_u1p16: %0d errors", errors);
    end
    $display("from_u1p16: %0d results checked", checked);
    $display("PASS");
    $finish;
  end

endmodule
