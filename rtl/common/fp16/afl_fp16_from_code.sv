// Signed 20-bit component code to FP16, RNE(code / 65535)
//
// 1/65535 = 2^-16 + 2^-32 + 2^-48 + ..., so three shifted copies of the
// magnitude give the quotient to within 2^-43. That is enough for correct
// rounding: the quotient is an integer or has a binary expansion that
// repeats every 16 bits and holds both a zero and a one in every period, so
// neither a tie nor a carry from the missing tail can change the result.
// The sum is formed over two stages, its leading one is found by 16-bit
// segments, and the normalizing shift is taken coarse and then fine, so no
// stage holds more than a 21-bit carry chain.
module afl_fp16_from_code (
    input  logic        clk,
    input  logic        en,
    input  logic [19:0] code,
    output logic [15:0] value
);

  localparam int unsigned SumW = 52;  // units of 2^-48
  localparam int unsigned SegmentW = 16;
  localparam int unsigned Segments = 4;
  localparam int unsigned WideW = SegmentW * Segments;
  localparam int unsigned PositionW = 4;
  localparam int unsigned NormalLead = 34;  // 2^-14 in units of 2^-48

  // Stage 1: magnitude
  logic [19:0] magnitude_q;
  logic sign_q[6];

  always_ff @(posedge clk) begin
    if (en) begin
      magnitude_q <= code[19] ? -code : code;
      sign_q[0]   <= code[19];
      for (int s = 1; s < 6; s++) begin
        sign_q[s] <= sign_q[s-1];
      end
    end
  end

  // Stage 2: magnitude times 2^16 + 1
  logic [36:0] low_sum_q;
  logic [19:0] magnitude_q2;

  always_ff @(posedge clk) begin
    if (en) begin
      low_sum_q    <= {21'(magnitude_q) + 21'(magnitude_q[19:16]), magnitude_q[15:0]};
      magnitude_q2 <= magnitude_q;
    end
  end

  // Stage 3: plus magnitude times 2^32
  logic [SumW-1:0] sum_q;

  always_ff @(posedge clk) begin
    if (en) begin
      sum_q <= {20'(magnitude_q2 + 20'(low_sum_q[36:32])), low_sum_q[31:0]};
    end
  end

  // Stage 4: leading one of each segment, and the subnormal result
  logic [WideW-1:0] wide_q;
  logic [Segments-1:0] occupied_q;
  logic [Segments-1:0][PositionW-1:0] position_q;
  logic zero_q[3];
  logic small_q[3];
  logic [9:0] small_fraction_q[3];
  logic small_round_q[3];
  logic small_sticky_q[3];

  always_ff @(posedge clk) begin
    if (en) begin
      logic [WideW-1:0] wide;
      wide = WideW'(sum_q);
      for (int k = 0; k < Segments; k++) begin
        logic [SegmentW-1:0] segment;
        segment = wide[k*SegmentW+:SegmentW];
        occupied_q[k] <= segment != '0;
        position_q[k] <= '0;
        for (int i = 0; i < SegmentW; i++) begin
          if (segment[i]) begin
            position_q[k] <= PositionW'(i);
          end
        end
      end
      wide_q <= wide;
      zero_q[0] <= sum_q == '0;
      small_q[0] <= sum_q[SumW-1:NormalLead] == '0;
      small_fraction_q[0] <= sum_q[33:24];
      small_round_q[0] <= sum_q[23];
      small_sticky_q[0] <= sum_q[22:0] != '0;
    end
  end

  // Stage 5: exponent and coarse shift by whole segments
  logic [WideW-1:0] coarse_q;
  logic [PositionW-1:0] fine_q;
  logic [4:0] exponent_q[2];

  always_ff @(posedge clk) begin
    if (en) begin
      logic [1:0] top;
      logic [5:0] lead;
      top = '0;
      for (int k = 1; k < Segments; k++) begin
        if (occupied_q[k]) begin
          top = 2'(k);
        end
      end
      lead = {top, position_q[top]};
      coarse_q <= wide_q << {2'(Segments - 1) - top, 4'd0};
      fine_q <= PositionW'(SegmentW - 1) - position_q[top];
      exponent_q[0] <= 5'(lead - 6'(NormalLead - 1));
      zero_q[1] <= zero_q[0];
      small_q[1] <= small_q[0];
      small_fraction_q[1] <= small_fraction_q[0];
      small_round_q[1] <= small_round_q[0];
      small_sticky_q[1] <= small_sticky_q[0];
    end
  end

  // Stage 6: fine shift, leading one at the top bit
  logic [9:0] fraction_q;
  logic round_q;
  logic sticky_q;

  always_ff @(posedge clk) begin
    if (en) begin
      // The leading one and the bits the shift fills are not read.
      /* verilator lint_off UNUSEDSIGNAL */
      logic [WideW-1:0] normal;
      /* verilator lint_on UNUSEDSIGNAL */
      normal = coarse_q << fine_q;
      fraction_q <= normal[WideW-2-:10];
      round_q <= normal[WideW-12];
      sticky_q <= normal[WideW-13:0] != '0;
      exponent_q[1] <= exponent_q[0];
      zero_q[2] <= zero_q[1];
      small_q[2] <= small_q[1];
      small_fraction_q[2] <= small_fraction_q[1];
      small_round_q[2] <= small_round_q[1];
      small_sticky_q[2] <= small_sticky_q[1];
    end
  end

  // Stage 7: round to FP16. Subnormals (below 2^-14) round at 2^-24, bit 24.
  always_ff @(posedge clk) begin
    if (en) begin
      logic [14:0] magnitude;
      logic round_bit;
      logic sticky;
      if (small_q[2]) begin
        magnitude = 15'(small_fraction_q[2]);
        round_bit = small_round_q[2];
        sticky = small_sticky_q[2];
      end else begin
        magnitude = {exponent_q[1], fraction_q};
        round_bit = round_q;
        sticky = sticky_q;
      end
      magnitude = magnitude + 15'(round_bit && (sticky || magnitude[0]));
      value <= zero_q[2] ? '0 : {sign_q[5], magnitude};
    end
  end

endmodule
