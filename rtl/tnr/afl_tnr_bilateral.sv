// 5x5 bilateral filter of one channel of one pixel. Tap weights are the
// domain coefficient by distance times the range table entry picked by the
// 12-bit difference to the center, both 256 when their filter is off. The
// weighted sum is normalized by a reciprocal from a 128-entry seed table and
// one Newton step, so no divider is needed. A fixed pipeline of
// TNR_BILATERAL_LATENCY stages.
module afl_tnr_bilateral
  import afl_pkg::*;
  import afl_tnr_pkg::*;
(
    input  logic                clk,
    input  logic                domain_en,
    input  logic                range_en,
    input  logic    [ 5:0][7:0] domain,
    input  logic    [63:0][7:0] range_table,
    input  logic    [ 3:0]      range_shift,
    input  code16_t [ 4:0][4:0] taps,         // rows, columns
    output code16_t             filtered
);

  localparam int unsigned Taps = 25;
  localparam int unsigned Center = 12;

  // Reciprocal seeds, T[i] = floor((2^25 + b) / 2b) with b = 257 + 2i
  function automatic logic [127:0][15:0] seed_table();
    logic [127:0][15:0] table_value;
    for (int i = 0; i < 128; i++) begin
      longint b;
      b = 257 + 2 * i;
      table_value[i] = 16'(((64'd1 << 25) + 64'(b)) / (64'(2 * b)));
    end
    return table_value;
  endfunction

  localparam logic [127:0][15:0] Seed = seed_table();

  code16_t [Taps-1:0] value;
  always_comb begin
    for (int r = 0; r < 5; r++) begin
      for (int c = 0; c < 5; c++) begin
        value[5*r+c] = taps[r][c];
      end
    end
  end

  // Center value beside the pipeline
  code16_t center_q[1:10];
  always_ff @(posedge clk) begin
    center_q[1] <= value[Center];
    for (int s = 2; s <= 10; s++) begin
      center_q[s] <= center_q[s-1];
    end
  end

  // 1: range index
  logic [Taps-1:0][5:0] index_q;
  code16_t [Taps-1:0] value1_q;
  always_ff @(posedge clk) begin
    for (int t = 0; t < Taps; t++) begin
      logic [11:0] a;
      logic [11:0] b;
      logic [11:0] distance;
      a = value[t][15:4];
      b = value[Center][15:4];
      distance = (a > b ? a - b : b - a) >> range_shift;
      index_q[t] <= distance > 12'd63 ? 6'd63 : 6'(distance);
    end
    value1_q <= value;
  end

  // 2: tap weights
  logic [Taps-1:0][8:0] weight_q;
  code16_t [Taps-1:0] value2_q;
  always_ff @(posedge clk) begin
    for (int t = 0; t < Taps; t++) begin
      logic [8:0] d;
      logic [8:0] r;
      d = domain_en ? 9'(domain[domain_index(t/5-2, t%5-2)]) : 9'd256;
      r = range_en ? 9'(range_table[index_q[t]]) : 9'd256;
      weight_q[t] <= 9'((18'(d) * 18'(r)) >> 8);
    end
    value2_q <= value1_q;
  end

  // 3: products
  logic [Taps-1:0][24:0] product_q;
  logic [Taps-1:0][ 8:0] weight3_q;
  always_ff @(posedge clk) begin
    for (int t = 0; t < Taps; t++) begin
      product_q[t] <= 25'(weight_q[t] * value2_q[t]);
    end
    weight3_q <= weight_q;
  end

  // 4: sums of five
  logic [4:0][27:0] part_q;
  logic [4:0][11:0] weight_part_q;
  always_ff @(posedge clk) begin
    for (int g = 0; g < 5; g++) begin
      logic [27:0] sum;
      logic [11:0] weight_sum;
      sum = '0;
      weight_sum = '0;
      for (int t = 5 * g; t < 5 * g + 5; t++) begin
        sum = sum + 28'(product_q[t]);
        weight_sum = weight_sum + 12'(weight3_q[t]);
      end
      part_q[g] <= sum;
      weight_part_q[g] <= weight_sum;
    end
  end

  // 5: totals, the value sum in carry-save form
  function automatic logic [1:0][29:0] compress(input logic [29:0] a, input logic [29:0] b,
                                                input logic [29:0] c);
    logic [1:0][29:0] result;
    result[0] = a ^ b ^ c;
    result[1] = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  logic [1:0][29:0] save_q;
  logic [29:0] sum_q[6:10];
  logic [12:0] weight_total_q;
  always_ff @(posedge clk) begin
    logic [1:0][29:0] level1;
    logic [1:0][29:0] level2;
    logic [12:0] weight_sum;
    weight_sum = '0;
    for (int g = 0; g < 5; g++) begin
      weight_sum = weight_sum + 13'(weight_part_q[g]);
    end
    level1 = compress(30'(part_q[0]), 30'(part_q[1]), 30'(part_q[2]));
    level2 = compress(level1[0], level1[1], 30'(part_q[3]));
    save_q <= compress(level2[0], level2[1], 30'(part_q[4]));
    weight_total_q <= weight_sum;
  end

  // 6: normalize, n = Wsum << (12 - e)
  logic [3:0] exponent_q[6:10];
  logic [12:0] normal_q;
  logic empty_q[6:10];
  always_ff @(posedge clk) begin
    logic [3:0] exponent;
    exponent = '0;
    for (int b = 0; b < 13; b++) begin
      if (weight_total_q[b]) begin
        exponent = 4'(b);
      end
    end
    exponent_q[6] <= exponent;
    normal_q <= weight_total_q << (4'd12 - exponent);
    empty_q[6] <= weight_total_q == '0;
    sum_q[6] <= save_q[0] + save_q[1];
    for (int s = 7; s <= 10; s++) begin
      exponent_q[s] <= exponent_q[s-1];
      empty_q[s] <= empty_q[s-1];
    end
  end

  // 7: seed
  logic [15:0] seed_q;
  logic [12:0] normal7_q;
  always_ff @(posedge clk) begin
    seed_q <= Seed[normal_q[11:5]];
    normal7_q <= normal_q;
    sum_q[7] <= sum_q[6];
  end

  // 8: error term, d = 2^29 - n r0
  logic [18:0] error_q;
  logic [15:0] seed8_q;
  always_ff @(posedge clk) begin
    logic [29:0] d;
    d = 30'd1 << 29;
    d = d - 30'(normal7_q * seed_q);
    error_q  <= 19'(d >> 10);
    seed8_q  <= seed_q;
    sum_q[8] <= sum_q[7];
  end

  // 9: Newton step
  logic [24:0] recip_q;
  always_ff @(posedge clk) begin
    recip_q  <= 25'((35'(seed8_q) * 35'(error_q)) >> 10);
    sum_q[9] <= sum_q[8];
  end

  // 10: quotient halves
  logic [42:0] low_q;
  logic [41:0] high_q;
  always_ff @(posedge clk) begin
    low_q <= 43'(sum_q[9] * recip_q[12:0]);
    high_q <= 42'(sum_q[9] * recip_q[24:13]);
    sum_q[10] <= sum_q[9];
  end

  // 11: round and shift by 24 + e
  code16_t filtered_q;
  always_ff @(posedge clk) begin
    logic [55:0] product;
    logic [55:0] rounded;
    product = 56'(low_q) + (56'(high_q) << 13);
    rounded = (product + (56'd1 << (23 + exponent_q[10]))) >> (24 + exponent_q[10]);
    if (empty_q[10]) begin
      filtered_q <= center_q[10];
    end else begin
      filtered_q <= rounded > 56'd65535 ? 16'hFFFF : 16'(rounded);
    end
  end

  assign filtered = filtered_q;

endmodule
