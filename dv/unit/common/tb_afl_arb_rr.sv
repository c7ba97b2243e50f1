// Unit test of afl_arb_rr against a reference pointer model
module tb_afl_arb_rr;

  localparam int unsigned TimeoutCycles = 20_000;
  localparam int Cycles = 8000;

  logic clk;
  logic rst_n;
  logic [3:0] req4;
  logic [3:0] grant4;
  logic [4:0] req5;
  logic [4:0] grant5;
  logic advance;
  int pointer4;
  int pointer5;
  int errors;
  int grants;

  afl_arb_rr #(
      .N(4)
  ) u_arb4 (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req4),
      .advance(advance),
      .grant  (grant4)
  );

  afl_arb_rr #(
      .N(5)
  ) u_arb5 (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req5),
      .advance(advance),
      .grant  (grant5)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // First requester at or after the pointer
  function automatic int pick(input logic [7:0] req, input int n, input int pointer);
    for (int k = 0; k < n; k++) begin
      if (req[(pointer+k)%n]) begin
        return (pointer + k) % n;
      end
    end
    return -1;
  endfunction

  // Reference model
  always @(posedge clk) begin
    automatic int expect4 = 0;
    automatic int expect5 = 0;
    if (!rst_n) begin
      pointer4 <= 0;
      pointer5 <= 0;
    end else begin
      expect4 = pick(8'(req4), 4, pointer4);
      expect5 = pick(8'(req5), 5, pointer5);
      if (grant4 != (expect4 < 0 ? 4'b0 : 4'(1 << expect4))) begin
        errors++;
        $error("arb_rr 4: req %b grant %b, expected requester %0d", req4, grant4, expect4);
      end
      if (grant5 != (expect5 < 0 ? 5'b0 : 5'(1 << expect5))) begin
        errors++;
        $error("arb_rr 5: req %b grant %b, expected requester %0d", req5, grant5, expect5);
      end
      if (advance && expect4 >= 0) begin
        pointer4 <= (expect4 + 1) % 4;
        grants++;
      end
      if (advance && expect5 >= 0) begin
        pointer5 <= (expect5 + 1) % 5;
      end
    end
  end

  // Watchdog
  initial begin
    repeat (TimeoutCycles) @(posedge clk);
    $fatal(1, "tb_afl_arb_rr: watchdog expired");
  end

  initial begin
    errors = 0;
    grants = 0;
    req4 = '0;
    req5 = '0;
    advance = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    for (int n = 0; n < Cycles; n++) begin
      @(negedge clk);
      if (n < 200) begin
        req4 = '1;
        req5 = '1;
        advance = 1'b1;
      end else begin
        req4 = 4'($urandom());
        req5 = 5'($urandom());
        advance = $urandom_range(0, 3) != 0;
      end
    end

    @(negedge clk);
    if (errors != 0) begin
      $fatal(1, "tb_afl_arb_rr: %0d errors", errors);
    end
    $display("arb_rr: %0d grants checked", grants);
    $display("PASS");
    $finish;
  end

endmodule
