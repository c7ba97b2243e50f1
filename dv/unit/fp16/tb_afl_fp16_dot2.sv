// Unit test of afl_fp16_dot2, corner and random operands against the exact model
module tb_afl_fp16_dot2;
  import afl_fp16_pkg::*;
  import afl_fp16_model_pkg::*;

  localparam int unsigned Latency = DOT2_LATENCY;
  localparam int unsigned Operands = 400000;

  logic clk;
  logic en;
  logic [16:0] fa;
  logic [16:0] fb;
  logic [15:0] a;
  logic [15:0] b;
  logic [15:0] y;
  logic [15:0] expected[$];
  int errors;
  int checked;

  afl_fp16_dot2 u_dut (
      .clk(clk),
      .en (en),
      .fa (fa),
      .a  (a),
      .fb (fb),
      .b  (b),
      .y  (y)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Compare once the pipeline has been enabled Latency times
  always @(posedge clk) begin
    if (en) begin
      expected.push_back(16'(dot2(fa, a, fb, b)));
      if (expected.size() > Latency) begin
        void'(expected.pop_front());
      end
    end
  end

  always @(negedge clk) begin
    if (expected.size() == Latency) begin
      checked++;
      if (y !== expected[0]) begin
        errors++;
        if (errors < 10) begin
          $error("afl_fp16_dot2: got %h, expected %h", y, expected[0]);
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
      fa = random_factor();
      fb = random_factor();
      a  = random_fp16();
      b  = random_fp16();
      if (n % 5 == 0) begin
        b  = {~a[15], a[14:0]};
        fb = fa;
      end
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
      $fatal(1, "tb_afl_fp16_dot2: %0d errors", errors);
    end
    $display("dot2: %0d results checked", checked);
    $display("PASS");
    $finish;
  end

endmodule
