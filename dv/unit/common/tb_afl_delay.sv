// Unit test of afl_delay, one and several stages, random enables
module tb_afl_delay;

  localparam int unsigned WIDTH = 12;
  localparam int unsigned DEPTH = 5;
  localparam int unsigned Cycles = 2000;
  localparam int unsigned TimeoutCycles = 10_000;

  logic clk;
  logic enable;
  logic [WIDTH-1:0] in_data;
  logic [WIDTH-1:0] out_long;
  logic [WIDTH-1:0] out_short;

  afl_delay #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_long (
      .clk     (clk),
      .enable  (enable),
      .in_data (in_data),
      .out_data(out_long)
  );

  afl_delay #(
      .WIDTH(WIDTH),
      .DEPTH(1)
  ) u_short (
      .clk     (clk),
      .enable  (enable),
      .in_data (in_data),
      .out_data(out_short)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Watchdog
  initial begin
    repeat (TimeoutCycles) @(posedge clk);
    $fatal(1, "tb_afl_delay: watchdog expired");
  end

  // Reference: the words taken on enabled edges, newest first
  logic [WIDTH-1:0] taken[$];
  int errors;

  always @(posedge clk) begin
    if (enable) begin
      taken.push_front(in_data);
    end
  end

  initial begin
    errors  = 0;
    enable  = 1'b0;
    in_data = '0;
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      if (taken.size() >= DEPTH && out_long !== taken[DEPTH-1]) begin
        errors++;
        $error("delay: %0d stages gave %h, expected %h", DEPTH, out_long, taken[DEPTH-1]);
      end
      if (taken.size() >= 1 && out_short !== taken[0]) begin
        errors++;
        $error("delay: one stage gave %h, expected %h", out_short, taken[0]);
      end
      enable  = $urandom_range(0, 3) != 0;
      in_data = WIDTH'($urandom);
    end
    if (errors != 0) begin
      $fatal(1, "tb_afl_delay: %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
