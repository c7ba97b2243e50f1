// Unit test of afl_ram_1r1w at flop and macro sizes
module tb_afl_ram_1r1w;

  localparam int unsigned TimeoutCycles = 200_000;

  logic clk;
  logic rst_n;
  logic [3:0] done;
  int errors[4];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
  end

  tb_afl_ram_1r1w_size #(
      .WIDTH(256),
      .DEPTH(128)
  ) u_128x256 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_afl_ram_1r1w_size #(
      .WIDTH(80),
      .DEPTH(512)
  ) u_512x80 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[1]),
      .errors(errors[1])
  );

  tb_afl_ram_1r1w_size #(
      .WIDTH(64),
      .DEPTH(256)
  ) u_256x64 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[2]),
      .errors(errors[2])
  );

  tb_afl_ram_1r1w_size #(
      .WIDTH(8),
      .DEPTH(16)
  ) u_16x8 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[3]),
      .errors(errors[3])
  );

  // Watchdog
  initial begin
    repeat (TimeoutCycles) @(posedge clk);
    $fatal(1, "tb_afl_ram_1r1w: watchdog expired");
  end

  initial begin
    wait (done == '1);
    if (errors.sum() != 0) begin
      $fatal(1, "tb_afl_ram_1r1w: %0d errors", errors.sum());
    end
    $display("PASS");
    $finish;
  end

endmodule
