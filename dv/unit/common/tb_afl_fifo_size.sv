// Random backpressure on one afl_fifo size, checked against a queue
module tb_afl_fifo_size #(
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned DEPTH  = 8,
    parameter int unsigned CYCLES = 6000
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors
);

  localparam int Words = (WIDTH + 31) / 32;
  localparam int CountWidth = $clog2(DEPTH + 1);
  localparam int StreamCycles = 400;

  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;
  logic [CountWidth-1:0] count;

  logic [WIDTH-1:0] expected[$];
  int in_rate;
  int out_rate;
  bit in_taken;
  int pushes;
  int pops;
  int full_seen;

  afl_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [Words*32-1:0] wide;
    for (int i = 0; i < Words; i++) begin
      wide[i*32+:32] = $urandom();
    end
    return wide[WIDTH-1:0];
  endfunction

  // Monitor
  always @(posedge clk) begin
    if (rst_n) begin
      if (int'(count) != expected.size()) begin
        errors++;
        $error("fifo %0dx%0d: count %0d, expected %0d", DEPTH, WIDTH, count, expected.size());
      end
      if (int'(count) == int'(DEPTH)) begin
        full_seen++;
      end
      if (out_valid && out_ready) begin
        pops++;
        if (expected.size() == 0) begin
          errors++;
          $error("fifo %0dx%0d: pop from empty", DEPTH, WIDTH);
        end else if (out_data !== expected.pop_front()) begin
          errors++;
          $error("fifo %0dx%0d: out_data %h out of order", DEPTH, WIDTH, out_data);
        end
      end
      in_taken = in_valid && in_ready;
      if (in_taken) begin
        pushes++;
        expected.push_back(in_data);
      end
    end
  end

  // Drivers
  task automatic drive(input int cycles);
    for (int n = 0; n < cycles; n++) begin
      @(negedge clk);
      if (!in_valid || in_taken) begin
        in_valid = $urandom_range(0, 99) < in_rate;
        in_data  = random_word();
      end
      out_ready = $urandom_range(0, 99) < out_rate;
    end
  endtask

  initial begin
    automatic int start_pops = 0;

    errors = 0;
    done = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    in_taken = 1'b0;
    pushes = 0;
    pops = 0;
    full_seen = 0;
    @(posedge rst_n);

    // Fill, then drain
    in_rate  = 100;
    out_rate = 0;
    drive(DEPTH + 8);
    in_rate  = 0;
    out_rate = 100;
    drive(DEPTH + 8);

    // Full rate both sides
    in_rate  = 100;
    out_rate = 100;
    drive(16);
    start_pops = pops;
    drive(StreamCycles);
    if (pops - start_pops != StreamCycles) begin
      errors++;
      $error("fifo %0dx%0d: %0d pops in %0d cycles at full rate", DEPTH, WIDTH, pops - start_pops,
             StreamCycles);
    end

    // Random backpressure
    for (int phase = 0; phase < int'(CYCLES / 200); phase++) begin
      in_rate  = $urandom_range(10, 100);
      out_rate = $urandom_range(10, 100);
      drive(200);
    end

    // Drain
    in_rate  = 0;
    out_rate = 100;
    drive(DEPTH + 8);
    if (expected.size() != 0 || full_seen == 0) begin
      errors++;
      $error("fifo %0dx%0d: %0d words left, full seen %0d times", DEPTH, WIDTH, expected.size(),
             full_seen);
    end
    $display("fifo %0dx%0d: %0d words passed", DEPTH, WIDTH, pops);
    done = 1'b1;
  end

endmodule
