// Unit test of afl_recip: the specification's integer steps and a bound on
// the relative error, for random values, powers of two and table edges
module tb_afl_recip;

  localparam int unsigned WIDTH = 48;
  localparam int unsigned ExpW = $clog2(WIDTH);
  localparam int unsigned Values = 20000;
  localparam real Bound = 2.0 ** -19;

  logic clk;
  logic enable;
  logic [WIDTH-1:0] value;
  logic [WIDTH-1:0] side_in;
  logic [ExpW-1:0] exponent;
  logic [23:0] recip;
  logic [WIDTH-1:0] side_out;

  afl_recip #(
      .WIDTH(WIDTH),
      .T    (logic [WIDTH-1:0])
  ) u_dut (
      .clk     (clk),
      .enable  (enable),
      .value   (value),
      .side_in (side_in),
      .exponent(exponent),
      .recip   (recip),
      .side_out(side_out)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  localparam int unsigned Latency = 10;

  longint unsigned sent[$];
  int errors;
  int checked;
  real worst;
  bit enabled_edge;
  // Steps 3 to 5 of the perspective divide in the interface specification
  function automatic longint spec_recip(input longint unsigned v, output int e);
    longint unsigned mant;
    longint k;
    longint r0;
    longint d;
    e = 0;
    for (int b = 0; b < WIDTH; b++) begin
      if (v[b]) e = b;
    end
    mant = e >= 23 ? v >> (e - 23) : v << (23 - e);
    k = longint'(mant >> 14) - 512;
    r0 = (2 * (longint'(1) << 23) + (1025 + 2 * k)) / (2 * (1025 + 2 * k));
    d = (longint'(1) << 36) - longint'(mant) * r0;
    return (r0 << 11) + ((r0 * d) >>> 25);
  endfunction

  function automatic longint unsigned pick(input int n);
    longint unsigned v;
    case (n % 4)
      0: v = {$urandom(), $urandom()};
      1: v = longint'(1) << ($urandom() % WIDTH);
      2:
      v = ((longint'(1) << 23) + (longint'($urandom() % 512) << 14) +
              (($urandom() % 2) ? 0 : 16383)) << ($urandom() % 24);
      default: v = {$urandom(), $urandom()} >> ($urandom() % 47);
    endcase
    v = v & ((longint'(1) << WIDTH) - 1);
    return v == 0 ? 1 : v;
  endfunction

  initial begin
    errors  = 0;
    checked = 0;
    worst   = 0.0;
    enable  = 1'b0;
    value   = '0;
    side_in = '0;
    repeat (4) @(posedge clk);
    for (int n = 0; n < Values; n++) begin
      longint unsigned v;
      v = pick(n);
      value   <= v;
      side_in <= v;
      enable  <= ($urandom() % 4) != 0;
      @(posedge clk);
    end
    enable <= 1'b0;
    @(posedge clk);
    $display("tb_afl_recip: %0d values, worst relative error %g", checked, worst);
    if (errors != 0 || checked < Values / 2) begin
      $fatal(1, "tb_afl_recip: %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

  always @(posedge clk) begin
    enabled_edge <= enable;
    if (enable) begin
      sent.push_back(value);
    end
  end

  // After an enabled edge the output belongs to the value taken Latency edges back
  always @(negedge clk) begin
    if (enabled_edge && sent.size() >= Latency) begin
      longint unsigned v;
      longint want;
      int e;
      real rel;
      while (sent.size() > Latency) begin
        void'(sent.pop_front());
      end
      v = sent[0];
      want = spec_recip(v, e);
      rel = real'(recip) / 16777216.0 * (2.0 ** (-real'(exponent))) * real'(v) - 1.0;
      if (rel < 0) rel = -rel;
      if (rel > worst) worst = rel;
      checked++;
      if (int'(exponent) != e || longint'(recip) != want || rel > Bound || side_out != v) begin
        errors++;
        if (errors < 10) begin
          $error("recip of %0d: got e %0d r %0d, want e %0d r %0d, relative error %g", v, exponent,
                 recip, e, want, rel);
        end
      end
    end
  end

endmodule
