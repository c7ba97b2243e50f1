// Signed 20-bit component code to FP16, RNE(code / 65535)
//
// 1/65535 = 2^-16 + 2^-32 + 2^-48 + ..., so three shifted copies of the
// magnitude give the quotient to within 2^-43. That is enough for correct
// rounding: the quotient is an integer or has a binary expansion that
// repeats every 16 bits and holds both a zero and a one in every period, so
// neither a tie nor a carry from the missing tail can change the result.
module afl_fp16_from_code (
    input  logic        clk,
    input  logic        en,
    input  logic [19:0] code,
    output logic [15:0] value
);

  localparam int unsigned SumW = 52;  // units of 2^-48
  localparam int unsigned LeadW = 6;

  // Stage 1: magnitude times 2^32 + 2^16 + 1, and its leading one
  logic [SumW-1:0] sum_q;
  logic [LeadW-1:0] lead_q;
  logic sign_q;

  always_ff @(posedge clk) begin
    if (en) begin
      logic [19:0] magnitude;
      logic [SumW-1:0] sum;
      logic [LeadW-1:0] lead;
      magnitude = code[19] ? -code : code;
      sum = (SumW'(magnitude) << 32) + (SumW'(magnitude) << 16) + SumW'(magnitude);
      lead = '0;
      for (int i = 0; i < SumW; i++) begin
        if (sum[i]) begin
          lead = LeadW'(i);
        end
      end
      sum_q  <= sum;
      lead_q <= lead;
      sign_q <= code[19];
    end
  end

  // Stage 2: round to FP16. Subnormals (below 2^-14) round at 2^-24, bit 24.
  always_ff @(posedge clk) begin
    if (en) begin
      logic [SumW-1:0] normal;
      logic [14:0] magnitude;
      logic round_bit;
      logic sticky;
      normal = sum_q << (LeadW'(SumW - 1) - lead_q);
      if (lead_q >= LeadW'(34)) begin
        round_bit = normal[SumW-12];
        sticky = normal[SumW-13:0] != '0;
        magnitude = {5'(lead_q - LeadW'(33)), normal[SumW-2-:10]};
      end else begin
        round_bit = sum_q[23];
        sticky = sum_q[22:0] != '0;
        magnitude = 15'(sum_q[33:24]);
      end
      magnitude = magnitude + 15'(round_bit && (sticky || magnitude[0]));
      value <= sum_q == '0 ? '0 : {sign_q, magnitude};
    end
  end

endmodule
