// Reciprocal of a positive integer as an exponent and a 24-bit mantissa
// reciprocal. The value is normalized to a mantissa M in [1, 2), a 512-entry
// table gives a 13-bit seed and one Newton step refines it, so that
// 1 / value = recip 2^-24 2^-exponent within about 2^-20. Every multiply is at
// most 13x14 bits and the side data leaves with its result.
module afl_recip #(
    parameter int unsigned WIDTH = 48,
    parameter type T = logic
) (
    input  logic                     clk,
    input  logic                     enable,
    input  logic [        WIDTH-1:0] value,
    input  T                         side_in,
    output logic [$clog2(WIDTH)-1:0] exponent,
    output logic [             23:0] recip,
    output T                         side_out
);

  localparam int unsigned ExpW = $clog2(WIDTH);
  localparam int unsigned MantW = 24;
  localparam int unsigned SeedW = 13;
  localparam int unsigned IndexW = 9;
  localparam int unsigned HalfW = 12;
  localparam int unsigned ErrW = 28;
  localparam int unsigned ErrHalfW = 14;
  localparam int unsigned Stages = 10;

  typedef logic [ExpW-1:0] exp_t;

  // Side data and exponent
  T side_q[Stages];
  exp_t exp_q[2:Stages];

  always_ff @(posedge clk) begin
    if (enable) begin
      side_q[0] <= side_in;
      for (int stage = 1; stage < Stages; stage++) begin
        side_q[stage] <= side_q[stage-1];
      end
    end
  end

  // Stage 1: input
  logic [WIDTH-1:0] value_1;

  always_ff @(posedge clk) begin
    if (enable) begin
      value_1 <= value;
    end
  end

  // Stage 2: leading one
  exp_t lead_1;
  logic [WIDTH-1:0] value_2;

  // Leading one in two levels: within each byte, then the highest busy byte
  localparam int unsigned Groups = (WIDTH + 7) / 8;

  logic [Groups*8-1:0] padded_1;
  logic [Groups-1:0] busy_1;
  logic [Groups-1:0][2:0] inner_1;

  assign padded_1 = (Groups * 8)'(value_1);

  always_comb begin
    for (int group = 0; group < Groups; group++) begin
      logic [7:0] byte_bits;
      byte_bits = padded_1[8*group+:8];
      busy_1[group] = byte_bits != '0;
      inner_1[group] = '0;
      for (int k = 0; k < 8; k++) begin
        if (byte_bits[k]) begin
          inner_1[group] = 3'(k);
        end
      end
    end
    lead_1 = '0;
    for (int group = 0; group < Groups; group++) begin
      if (busy_1[group]) begin
        lead_1 = exp_t'({group[ExpW-4:0], inner_1[group]});
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      value_2  <= value_1;
      exp_q[2] <= lead_1;
      for (int stage = 3; stage <= Stages; stage++) begin
        exp_q[stage] <= exp_q[stage-1];
      end
    end
  end

  // Stage 3: mantissa
  logic [WIDTH-1:0] aligned_2;
  logic [MantW-1:0] mant_2;
  logic [MantW-1:0] mant_3;

  assign aligned_2 = value_2 << (exp_t'(WIDTH - 1) - exp_q[2]);
  assign mant_2 = MantW'(aligned_2 >> (WIDTH - MantW));

  always_ff @(posedge clk) begin
    if (enable) begin
      mant_3 <= mant_2;
    end
  end

  // Stage 4: seed
  logic [SeedW-1:0] seed_3;
  logic [MantW-1:0] mant_4;
  logic [SeedW-1:0] seed_4;

  afl_recip_seed u_seed (
      .index(mant_3[MantW-2-:IndexW]),
      .seed (seed_3)
  );

  always_ff @(posedge clk) begin
    if (enable) begin
      mant_4 <= mant_3;
      seed_4 <= seed_3;
    end
  end

  // Stage 5: M R0 in two halves
  logic [HalfW+SeedW-1:0] part_lo_5;
  logic [HalfW+SeedW-1:0] part_hi_5;
  logic [SeedW-1:0] seed_5;

  always_ff @(posedge clk) begin
    if (enable) begin
      part_lo_5 <= mant_4[HalfW-1:0] * seed_4;
      part_hi_5 <= mant_4[MantW-1:HalfW] * seed_4;
      seed_5 <= seed_4;
    end
  end

  // Stage 6: M R0
  logic [MantW+SeedW-1:0] product_6;
  logic [SeedW-1:0] seed_6;

  always_ff @(posedge clk) begin
    if (enable) begin
      product_6 <= ((MantW + SeedW)'(part_hi_5) << HalfW) + (MantW + SeedW)'(part_lo_5);
      seed_6 <= seed_5;
    end
  end

  // Stage 7: D = 2^36 - M R0, small because the seed is close
  logic [MantW+SeedW:0] error_full_6;
  logic signed [ErrW-1:0] error_7;
  logic [SeedW-1:0] seed_7;

  assign error_full_6 = (MantW + SeedW + 1)'(1) << (MantW + SeedW - 1);

  always_ff @(posedge clk) begin
    if (enable) begin
      error_7 <= ErrW'(error_full_6 - (MantW + SeedW + 1)'(product_6));
      seed_7  <= seed_6;
    end
  end

  // Stage 8: R0 D in two halves
  logic [ErrHalfW+SeedW-1:0] corr_lo_8;
  logic signed [ErrHalfW+SeedW:0] corr_hi_8;
  logic [SeedW-1:0] seed_8;

  always_ff @(posedge clk) begin
    if (enable) begin
      corr_lo_8 <= error_7[ErrHalfW-1:0] * seed_7;
      corr_hi_8 <= $signed(error_7[ErrW-1:ErrHalfW]) * $signed({1'b0, seed_7});
      seed_8 <= seed_7;
    end
  end

  // Stage 9: R0 D
  localparam int unsigned CorrW = ErrW + SeedW + 1;
  logic signed [CorrW-1:0] corr_9;
  logic [SeedW-1:0] seed_9;

  always_ff @(posedge clk) begin
    if (enable) begin
      corr_9 <= (CorrW'(corr_hi_8) <<< ErrHalfW) + $signed(CorrW'(corr_lo_8));
      seed_9 <= seed_8;
    end
  end

  // Stage 10: R1 = 2^11 R0 + floor(R0 D / 2^25)
  logic [MantW-1:0] recip_q;

  always_ff @(posedge clk) begin
    if (enable) begin
      recip_q <= (MantW'(seed_9) << (MantW - SeedW)) + MantW'(corr_9 >>> (MantW + 1));
    end
  end

  assign exponent = exp_q[Stages];
  assign recip = recip_q;
  assign side_out = side_q[Stages-1];

endmodule
