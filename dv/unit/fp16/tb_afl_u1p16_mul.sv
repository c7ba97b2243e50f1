// Unit test of afl_u1p16_mul, corner and random factors against the product rule
module tb_afl_u1p16_mul;
  import afl_fp16_pkg::*;
  import afl_fp16_model_pkg::*;

  localparam int unsigned Latency = U1P16_MUL_LATENCY;
  localparam int unsigned Operands = 200000;

  logic clk;
  logic en;
  logic [16:0] x;
  logic [16:0] y;
  logic [16:0] product;
  logic [16:0] expected[$];
  int errors;
  int checked;

  afl_u1p16_mul u_dut (
      .clk    (clk),
      .en     (en),
      .x      (x),
      .y      (y),
      .product(product)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Compare once the pipeline has been enabled Latency times
  always @(posedge clk) begin
    if (en) begin
      expected.push_back(17'(u1p16_mul(x, y)));
      if (expected.size() > Latency) begin
        void'(expected.pop_front());
      end
    end
  end

  always @(negedge clk) begin
    if (expected.size() == Latency) begin
      checked++;
      if (product !== expected[0]) begin
        errors++;
        if (errors < 10) begin
          $error("afl_u1p16_mul: got %h, expected %h", product, expected[0]);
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
      x  = random_factor();
      y  = random_factor();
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
      $fatal(1, "tb_afl_u1p16_mul: %0d errors", errors);
    end
    $display("u1p16_mul: %0d results checked", checked);
    $display("PASS");
    $finish;
  end

endmodule
