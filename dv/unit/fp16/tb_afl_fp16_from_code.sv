// Unit test of afl_fp16_from_code, every signed 20-bit code against an exact
// integer evaluation of RNE(code / 65535)
module tb_afl_fp16_from_code;

  localparam int unsigned Latency = 7;
  localparam int unsigned Codes = 1 << 20;

  logic clk;
  logic en;
  logic [19:0] code;
  logic [15:0] value;
  logic [15:0] expected[$];
  int errors;
  int checked;

  afl_fp16_from_code u_dut (
      .clk  (clk),
      .en   (en),
      .code (code),
      .value(value)
  );

  // Exponent e with 2^e <= m / 65535 < 2^(e+1), then the quotient at the
  // step 2^(e-10) (2^-24 below the normal range), rounded to nearest even
  function automatic logic [15:0] expect_value(input logic [19:0] word);
    longint magnitude;
    int exponent;
    longint unsigned scaled;
    longint unsigned quotient;
    longint unsigned remainder;
    logic [15:0] result;
    magnitude = word[19] ? -longint'($signed(word)) : longint'(word);
    if (magnitude == 0) begin
      return 16'h0000;
    end
    exponent = -14;
    for (int e = 4; e >= -14; e--) begin
      if ((longint'(65535) << (e + 14)) <= (magnitude << 14)) begin
        exponent = e;
        break;
      end
    end
    scaled = longint'(magnitude) << (24 - (exponent + 14));
    quotient = scaled / 65535;
    remainder = scaled % 65535;
    if (2 * remainder > 65535 || (2 * remainder == 65535 && quotient[0])) begin
      quotient++;
    end
    if (quotient >= 2048) begin
      quotient = quotient / 2;
      exponent++;
    end
    if (quotient < 1024) begin
      result = {1'b0, 5'd0, quotient[9:0]};
    end else begin
      result = {1'b0, 5'(exponent + 15), quotient[9:0]};
    end
    result[15] = word[19];
    return result;
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    if (en) begin
      expected.push_back(expect_value(code));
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
          $error("from_code: got %h, expected %h", value, expected[0]);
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
      code = 20'(n);
      @(posedge clk);
      if ($urandom_range(0, 15) == 0) begin
        @(negedge clk);
        en = 1'b0;
        @(posedge clk);
      end
    end
    @(negedge clk);
    en = 1'b0;
    if (errors != 0) begin
      $fatal(1, "tb_afl_fp16_from_code: %0d errors", errors);
    end
    $display("from_code: %0d results checked", checked);
    $display("PASS");
    $finish;
  end

endmodule
