// Unit test of afl_onehot_enc, exhaustive over the one-hot inputs
module tb_afl_onehot_enc;

  localparam int unsigned TimeoutCycles = 1000;

  logic clk;
  logic [7:0] onehot8;
  logic [2:0] index8;
  logic [4:0] onehot5;
  logic [2:0] index5;
  logic [1:0] onehot2;
  logic index2;

  afl_onehot_enc #(
      .N(8)
  ) u_enc8 (
      .onehot(onehot8),
      .index (index8)
  );

  afl_onehot_enc #(
      .N(5)
  ) u_enc5 (
      .onehot(onehot5),
      .index (index5)
  );

  afl_onehot_enc #(
      .N(2)
  ) u_enc2 (
      .onehot(onehot2),
      .index (index2)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Watchdog
  initial begin
    repeat (TimeoutCycles) @(posedge clk);
    $fatal(1, "tb_afl_onehot_enc: watchdog expired");
  end

  initial begin
    automatic int errors = 0;

    for (int i = 0; i < 8; i++) begin
      @(negedge clk);
      onehot8 = 8'(1 << i);
      onehot5 = 5'(1 << (i % 5));
      onehot2 = 2'(1 << (i % 2));
      @(posedge clk);
      if (int'(index8) != i || int'(index5) != i % 5 || int'(index2) != i % 2) begin
        errors++;
        $error("onehot_enc: bit %0d gave %0d, %0d, %0d", i, index8, index5, index2);
      end
    end
    if (errors != 0) begin
      $fatal(1, "tb_afl_onehot_enc: %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
