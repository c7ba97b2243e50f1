// Unit test of afl_skid
module tb_afl_skid;

  localparam int unsigned WIDTH = 24;
  localparam int unsigned TimeoutCycles = 50_000;
  localparam int StreamCycles = 400;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;

  logic [WIDTH-1:0] expected[$];
  int in_rate;
  int out_rate;
  bit in_taken;
  int pops;
  int errors;

  afl_skid #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Monitor
  always @(posedge clk) begin
    if (rst_n) begin
      if (out_valid && out_ready) begin
        pops++;
        if (expected.size() == 0) begin
          errors++;
          $error("skid: output with nothing in flight");
        end else if (out_data !== expected.pop_front()) begin
          errors++;
          $error("skid: out_data %h out of order", out_data);
        end
      end
      in_taken = in_valid && in_ready;
      if (in_taken) begin
        expected.push_back(in_data);
      end
      if (expected.size() > 2) begin
        errors++;
        $error("skid: %0d words held", expected.size());
      end
    end
  end

  // Drivers
  task automatic drive(input int cycles);
    for (int n = 0; n < cycles; n++) begin
      @(negedge clk);
      if (!in_valid || in_taken) begin
        in_valid = $urandom_range(0, 99) < in_rate;
        in_data  = WIDTH'($urandom());
      end
      out_ready = $urandom_range(0, 99) < out_rate;
    end
  endtask

  // Watchdog
  initial begin
    repeat (TimeoutCycles) @(posedge clk);
    $fatal(1, "tb_afl_skid: watchdog expired");
  end

  initial begin
    automatic int start_pops = 0;

    errors = 0;
    pops = 0;
    in_taken = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // Full rate
    in_rate = 100;
    out_rate = 100;
    drive(8);
    start_pops = pops;
    drive(StreamCycles);
    if (pops - start_pops != StreamCycles) begin
      errors++;
      $error("skid: %0d transfers in %0d cycles at full rate", pops - start_pops, StreamCycles);
    end

    // Random backpressure
    for (int phase = 0; phase < 30; phase++) begin
      in_rate  = $urandom_range(10, 100);
      out_rate = $urandom_range(10, 100);
      drive(200);
    end

    // Drain
    in_rate  = 0;
    out_rate = 100;
    drive(8);
    if (expected.size() != 0) begin
      errors++;
      $error("skid: %0d words left", expected.size());
    end
    if (errors != 0) begin
      $fatal(1, "tb_afl_skid: %0d errors", errors);
    end
    $display("skid: %0d words passed", pops);
    $display("PASS");
    $finish;
  end

endmodule
