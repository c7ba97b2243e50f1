// Unit test of afl_fp16_from_u16, every code against the exact model
module tb_afl_fp16_from_u16;
  import afl_fp16_pkg::*;
  import afl_fp16_model_pkg::*;

  localparam int unsigned Latency = FROM_U16_LATENCY;
  localparam int unsigned Codes = 65536;

  logic clk;
  logic en;
  logic [15:0] code;
  logic [15:0] value;
  logic [15:0] expected[$];
  int errors;
  int checked;

  afl_fp16_from_u16 u_dut (
      .clk  (clk),
      .en   (en),
      .code (code),
      .value(value)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Compare once the pipeline has been enabled Latency times
  always @(posedge clk) begin
    if (en) begin
      expected.push_back(from_u16(code));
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
          $error("from_u16: got %h, expected %h", value, expected[0]);
        end
      end
    end
  end

  initial begin
    errors = 0;
    checked = 0;
    en = 1'b0;
    code = '0;
    for (int n = 0; n < Codes + Latency; n++) begin
      @(negedge clk);
      en   = 1'b1;
      code = 16'(n);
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
      $fatal(1, "tb_afl_fp16_from_u16: %0d errors", errors);
    end
    $display("from_u16: %0d results checked", checked);
    $display("PASS");
    $finish;
  end

endmodule
