// Unit test of afl_arb_wrr against a reference model and grant run lengths
module tb_afl_arb_wrr;

  localparam int unsigned TimeoutCycles = 20_000;
  localparam int Cycles = 8000;
  localparam int N = 5;
  localparam int WeightWidth = 3;

  logic clk;
  logic rst_n;
  logic [N-1:0] req;
  logic [N-1:0] grant;
  logic advance;
  logic [WeightWidth-1:0] weight[N];
  int pointer;
  int used;
  int run_owner;
  int run_length;
  bit run_check;
  int runs;
  int errors;

  afl_arb_wrr #(
      .N(N),
      .WEIGHT_WIDTH(WeightWidth)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .advance(advance),
      .weight (weight),
      .grant  (grant)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic int pick(input logic [N-1:0] requests, input int start);
    for (int k = 0; k < N; k++) begin
      if (requests[(start+k)%N]) begin
        return (start + k) % N;
      end
    end
    return -1;
  endfunction

  // Reference model
  always @(posedge clk) begin
    automatic int winner = 0;
    automatic int taken = 0;
    if (!rst_n) begin
      pointer <= 0;
      used <= 0;
    end else begin
      winner = pick(req, pointer);
      if (grant != (winner < 0 ? '0 : N'(1 << winner))) begin
        errors++;
        $error("arb_wrr: req %b grant %b, expected requester %0d", req, grant, winner);
      end
      if (advance && winner >= 0) begin
        taken = winner == pointer ? used + 1 : 1;
        if (taken > int'(weight[winner])) begin
          pointer <= (winner + 1) % N;
          used <= 0;
        end else begin
          pointer <= winner;
          used <= taken;
        end
      end
    end
  end

  // Run lengths while everyone requests and every grant advances
  always @(posedge clk) begin
    if (rst_n && run_check && advance && grant != '0) begin
      if (grant[run_owner]) begin
        run_length++;
      end else begin
        if (runs > 0 && run_length != int'(weight[run_owner]) + 1) begin
          errors++;
          $error("arb_wrr: requester %0d held %0d grants with weight %0d", run_owner, run_length,
                 weight[run_owner]);
        end
        runs++;
        run_length = 1;
        for (int i = 0; i < N; i++) begin
          if (grant[i]) begin
            run_owner = i;
          end
        end
      end
    end
  end

  // Watchdog
  initial begin
    repeat (TimeoutCycles) @(posedge clk);
    $fatal(1, "tb_afl_arb_wrr: watchdog expired");
  end

  initial begin
    errors = 0;
    runs = 0;
    run_owner = 0;
    run_length = 0;
    run_check = 1'b0;
    req = '0;
    advance = 1'b0;
    for (int i = 0; i < N; i++) begin
      weight[i] = WeightWidth'(i * 3 % 8);
    end
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // Saturated
    @(negedge clk);
    req = '1;
    advance = 1'b1;
    run_check = 1'b1;
    repeat (300) @(negedge clk);
    run_check = 1'b0;
    if (runs < 20) begin
      errors++;
      $error("arb_wrr: only %0d grant runs seen", runs);
    end

    // Random
    for (int n = 0; n < Cycles; n++) begin
      @(negedge clk);
      req = N'($urandom());
      advance = $urandom_range(0, 3) != 0;
      if (n % 500 == 0) begin
        for (int i = 0; i < N; i++) begin
          weight[i] = WeightWidth'($urandom());
        end
      end
    end

    @(negedge clk);
    if (errors != 0) begin
      $fatal(1, "tb_afl_arb_wrr: %0d errors", errors);
    end
    $display("arb_wrr: %0d saturated runs checked", runs);
    $display("PASS");
    $finish;
  end

endmodule
