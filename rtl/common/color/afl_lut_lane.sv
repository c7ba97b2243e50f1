// Segmented LUT lane: one channel of one pixel through a curve
//
// The lane turns its input into a segment, an entry index and a fraction,
// reads the two neighbouring entries from a curve copy banked by entry index
// modulo eight, and interpolates them. Light addresses first scale an FP32
// value by the curve's U0.32 normalization, and code addresses wait beside
// them, so the RAMs are read between stages 6 and 7 in every mode. Every wide
// multiply is made of registered afl_mul partial products, and every add,
// negate and normalizing shift of more than 32 bits is split over stages.
//
// The header must hold the item's curve at stage 1 for code addresses and at
// stage 5 for light addresses; light-address curves are fixed for a job.
//
// With SCALING the PQ and inverse PQ lanes also take transfer selection 2,
// which replaces the curve by a scaling. The PQ scaling is the light address
// itself shifted down, and the inverse PQ scaling is fed through the FP32
// interpolation as a difference times a fraction, so neither adds a stage.
module afl_lut_lane
  import afl_color_pkg::*;
#(
    parameter  afl_lut_addr_e   ADDR      = LUT_ADDR_CODE16,
    parameter  afl_lut_result_e RESULT    = LUT_RESULT_P,
    parameter  int unsigned     INTERVALS = 512,
    parameter  bit              SCALING   = 1'b0,
    localparam int unsigned     WordAddrW = $clog2(INTERVALS / 8)
) (
    input logic clk,
    input logic en,
    input logic [31:0] in_value,  // code or P sign-extended, or FP32
    // Code addresses have no normalization.
    /* verilator lint_off UNUSEDSIGNAL */
    input afl_lut_set_t set,
    /* verilator lint_on UNUSEDSIGNAL */
    input afl_curve_hdr_t header,
    // Curve copy, read one cycle after the address
    output logic [7:0][WordAddrW-1:0] rd_addr,
    input logic [7:0][ENTRY_W-1:0] rd_data,
    input logic [ENTRY_W-1:0] end_entry,
    output logic [31:0] out_value
);

  localparam int unsigned FracW = ADDR == LUT_ADDR_CODE16 ? 12 : 20;
  localparam int unsigned FracHalfW = FracW / 2;
  localparam int unsigned ValueW = ADDR == LUT_ADDR_CODE16 ? 16 : 24;
  localparam int unsigned IndexW = 11;
  localparam logic [IndexW-1:0] EndIndex = IndexW'(INTERVALS);
  localparam int unsigned AddressStages = 4;
  localparam int unsigned IndexStage = AddressStages + 1;
  localparam int unsigned EntryStage = AddressStages + 4;

  typedef struct packed {
    logic             negate;
    logic             at_end;
    logic             direct;
    logic             direct_round;
    logic             interp;
    logic             scaling;
    logic [15:0]      scale;
    logic [10:0]      last;
    logic [3:0]       segment;
    logic [FracW-1:0] position;
    logic [31:0]      raw;           // m for code addresses, U for light addresses
  } address_t;

  // -------------------------------------------------------------------------
  // Stages 1 to 4: address
  // -------------------------------------------------------------------------
  address_t address_q4;

  if (ADDR == LUT_ADDR_LIGHT) begin : g_light
    // Stage 1: decode and partial products of significand and normalization
    logic [3:0][27:0] partial;
    logic [3:0][27:0] partial_q;
    logic [7:0] shift_q;
    logic beyond_q;
    logic zero_q;
    logic inf_q;
    address_t setting_q[3];

    for (genvar k = 0; k < 4; k++) begin : g_partial
      logic [11:0] significand_part;
      logic [15:0] norm_part;

      assign significand_part = k >= 2 ? {1'b1, in_value[22:12]} : in_value[11:0];
      assign norm_part = k % 2 == 1 ? set.norm[31:16] : set.norm[15:0];

      afl_mul #(
          .A_WIDTH(12),
          .B_WIDTH(16)
      ) u_mul (
          .a      (significand_part),
          .b      (norm_part),
          .product(partial[k])
      );
    end

    always_ff @(posedge clk) begin
      if (en) begin
        logic nan;
        logic negative;
        nan = in_value[30:23] == '1 && in_value[22:0] != '0;
        negative = in_value[31] && !nan;
        // A zero exponent clears the address below, so the leading one is
        // taken as set and no exponent decode reaches the multipliers.
        zero_q <= nan || (negative && !set.mirror) || in_value[30:23] == '0;
        inf_q <= in_value[30:0] == FP32_POS_INF[30:0];
        shift_q <= 8'd150 - in_value[30:23];
        beyond_q <= in_value[30:23] > 8'd150;
        partial_q <= partial;
        setting_q[0] <= '0;
        setting_q[0].negate <= negative && set.mirror;
        setting_q[0].direct <= set.direct;
        setting_q[0].direct_round <= set.direct_round;
        setting_q[0].interp <= set.interp;
        setting_q[0].scaling <= SCALING && set.scaling;
        setting_q[0].last <= set.last;
      end
    end

    // Stage 2: carry-save sum and the low part of the product. No column
    // holds more than three partial products, so one adder row reduces them.
    // Synthesis builds adds as ripples of about 55 ps a bit, so the product is
    // split where the carries of both parts run through about 22 bits: the
    // low 12 bits come from one product alone, and the top 12 from one
    // product and the carries.
    localparam int unsigned LowW = 34;
    logic [55:LowW] first_q;
    logic [55:LowW] second_q;
    logic [LowW-1:0] product_low_q;
    logic product_carry_q;
    logic [7:0] shift_q2;
    logic beyond_q2;
    logic zero_q2;
    logic inf_q2;

    always_ff @(posedge clk) begin
      if (en) begin
        logic [55:0] outer;
        logic [55:0] middle;
        logic [55:0] inner;
        logic [55:0] sum;
        logic [55:0] carry;
        outer  = {partial_q[3], partial_q[0]};
        middle = 56'(partial_q[2]) << 12;
        inner  = 56'(partial_q[1]) << 16;
        sum    = outer ^ middle ^ inner;
        carry  = ((outer & middle) | (outer & inner) | (middle & inner)) << 1;
        {product_carry_q, product_low_q} <= (LowW + 1)'(sum[LowW-1:0]) +
            (LowW + 1)'(carry[LowW-1:0]);
        first_q <= sum[55:LowW];
        second_q <= carry[55:LowW];
        shift_q2 <= shift_q;
        beyond_q2 <= beyond_q;
        zero_q2 <= zero_q;
        inf_q2 <= inf_q;
        setting_q[1] <= setting_q[0];
      end
    end

    // Stage 3: high part of the product
    logic [55:0] product_q;
    logic [7:0] shift_q3;
    logic beyond_q3;
    logic zero_q3;
    logic inf_q3;

    always_ff @(posedge clk) begin
      if (en) begin
        product_q <= {first_q + second_q + (56 - LowW)'(product_carry_q), product_low_q};
        shift_q3 <= shift_q2;
        beyond_q3 <= beyond_q2;
        zero_q3 <= zero_q2;
        inf_q3 <= inf_q2;
        setting_q[2] <= setting_q[1];
      end
    end

    // Stage 4: U = floor(m F), octave segment and position. Finite values in
    // the pipeline stay below 2^16, so an exponent above 150 can only be
    // reached by a wider value and is treated as the end.
    always_ff @(posedge clk) begin
      if (en) begin
        logic [55:0] shifted;
        logic [31:0] scaled;
        logic [ 4:0] lead;
        // The leading one and the bits below the position are dropped.
        /* verilator lint_off UNUSEDSIGNAL */
        logic [31:0] normal;
        /* verilator lint_on UNUSEDSIGNAL */
        shifted = product_q >> shift_q3;
        scaled  = zero_q3 ? '0 : shifted[31:0];
        lead    = '0;
        for (int i = 17; i < 32; i++) begin
          if (scaled[i]) begin
            lead = 5'(i);
          end
        end
        normal = scaled << (5'd31 - lead);
        address_q4 <= setting_q[2];
        address_q4.at_end <= !zero_q3 && (inf_q3 || beyond_q3 || shifted[55:32] != '0);
        address_q4.raw <= scaled;
        if (scaled < 32'h0002_0000) begin
          address_q4.segment  <= '0;
          address_q4.position <= FracW'({scaled[16:0], 3'd0});
        end else begin
          address_q4.segment  <= 4'(lead - 5'd16);
          address_q4.position <= FracW'(normal[30:11]);
        end
      end
    end

  end else begin : g_code
    // Stage 1: magnitude, segment and position, then wait for the light
    // addresses
    address_t address_q[AddressStages];

    always_ff @(posedge clk) begin
      if (en) begin
        logic negative;
        logic [31:0] magnitude;
        negative  = in_value[31];
        magnitude = !negative ? in_value : set.mirror ? -in_value : '0;
        address_q[0].negate <= negative && set.mirror;
        address_q[0].at_end <= magnitude >= (32'd1 << ValueW);
        address_q[0].direct <= set.direct;
        address_q[0].direct_round <= set.direct_round;
        address_q[0].interp <= set.interp;
        address_q[0].scaling <= SCALING && set.scaling;
        address_q[0].scale <= set.scale;
        address_q[0].last <= set.last;
        address_q[0].segment <= magnitude[ValueW-1-:4];
        address_q[0].position <= magnitude[FracW-1:0];
        address_q[0].raw <= magnitude;
        for (int s = 1; s < AddressStages; s++) begin
          address_q[s] <= address_q[s-1];
        end
      end
    end

    assign address_q4 = address_q[AddressStages-1];
  end

  // -------------------------------------------------------------------------
  // Stage 5: index and fraction
  // -------------------------------------------------------------------------
  logic [IndexW-1:0] index_q;
  logic [FracW-1:0] fraction_q5;
  // Only the sign, the last index and the scaling fields are read after the
  // index stage.
  /* verilator lint_off UNUSEDSIGNAL */
  address_t address_q5;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LNS_W-1:0] lns;
  logic [BASE_W-1:0] base;

  // Code-address segments are known at stage 1, so the header is read there.
  if (ADDR == LUT_ADDR_LIGHT) begin : g_header_late
    assign lns  = header.lns[address_q4.segment];
    assign base = header.base[address_q4.segment];
  end else begin : g_header_early
    logic [LNS_W-1:0] lns_q[AddressStages];
    logic [BASE_W-1:0] base_q[AddressStages];
    logic [3:0] early_segment;
    // Only the segment bits of the magnitude are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [31:0] early_magnitude;
    /* verilator lint_on UNUSEDSIGNAL */

    assign early_magnitude = !in_value[31] ? in_value : set.mirror ? -in_value : '0;
    assign early_segment   = early_magnitude[ValueW-1-:4];

    always_ff @(posedge clk) begin
      if (en) begin
        lns_q[0]  <= header.lns[early_segment];
        base_q[0] <= header.base[early_segment];
        for (int s = 1; s < AddressStages; s++) begin
          lns_q[s]  <= lns_q[s-1];
          base_q[s] <= base_q[s-1];
        end
      end
    end

    assign lns  = lns_q[AddressStages-1];
    assign base = base_q[AddressStages-1];
  end

  always_ff @(posedge clk) begin
    if (en) begin
      logic [ FracW+6:0] scaled;
      logic [IndexW-1:0] index;
      scaled = (FracW + 7)'(address_q4.position) << lns;
      index  = IndexW'(base) + IndexW'(scaled >> FracW);
      fraction_q5 <= address_q4.interp ? scaled[FracW-1:0] : '0;
      // Rounding a direct index adds one below the index bits, which is an
      // increment of the index bits by the bit below them.
      if (address_q4.direct) begin
        fraction_q5 <= '0;
        if (ADDR == LUT_ADDR_LIGHT) begin
          index = IndexW'(address_q4.raw[31:24]) +
              IndexW'(address_q4.direct_round && address_q4.raw[23]);
        end else begin
          index = address_q4.raw[18:8] + IndexW'(address_q4.direct_round && address_q4.raw[7]);
        end
      end
      index_q <= address_q4.at_end ? EndIndex : index;
      if (address_q4.at_end) begin
        fraction_q5 <= '0;
      end
      address_q5 <= address_q4;
    end
  end

  // -------------------------------------------------------------------------
  // Stage 6: neighbours and bank addresses
  // -------------------------------------------------------------------------
  typedef struct packed {
    logic [2:0] first_ram;
    logic [2:0] second_ram;
    logic       first_end;
    logic       second_end;
    logic       same;
  } pick_t;

  logic [IndexW-1:0] first;
  logic [IndexW-1:0] second;
  pick_t pick_q6;
  logic [FracW-1:0] fraction_q6;
  logic negate_q6;

  assign first  = index_q < address_q5.last ? index_q : address_q5.last;
  assign second = index_q + 1'b1 < address_q5.last ? index_q + 1'b1 : address_q5.last;

  always_ff @(posedge clk) begin
    if (en) begin
      for (int k = 0; k < 8; k++) begin
        rd_addr[k] <= WordAddrW'(first[2:0] == 3'(k) ? first >> 3 : second >> 3);
      end
      pick_q6.first_ram <= first[2:0];
      pick_q6.second_ram <= second[2:0];
      pick_q6.first_end <= first == EndIndex;
      pick_q6.second_end <= second == EndIndex;
      pick_q6.same <= first == second;
      fraction_q6 <= fraction_q5;
      negate_q6 <= address_q5.negate;
    end
  end

  // Stage 7: RAM read
  pick_t pick_q7;
  logic [FracW-1:0] fraction_q7;
  logic negate_q7;

  always_ff @(posedge clk) begin
    if (en) begin
      pick_q7 <= pick_q6;
      fraction_q7 <= fraction_q6;
      negate_q7 <= negate_q6;
    end
  end

  // Stage 8: entries
  logic [ENTRY_W-1:0] entry0_q;
  logic [ENTRY_W-1:0] entry1_q;
  logic [FracW-1:0] fraction_q8;
  logic negate_q8;

  always_ff @(posedge clk) begin
    if (en) begin
      logic [ENTRY_W-1:0] first_entry;
      first_entry = pick_q7.first_end ? end_entry : rd_data[pick_q7.first_ram];
      entry0_q <= first_entry;
      entry1_q <= pick_q7.same ? first_entry :
          pick_q7.second_end ? end_entry : rd_data[pick_q7.second_ram];
      fraction_q8 <= fraction_q7;
      negate_q8 <= negate_q7;
    end
  end

  // -------------------------------------------------------------------------
  // Stages 9 to 19: interpolation
  // -------------------------------------------------------------------------
  if (RESULT == LUT_RESULT_FP32) begin : g_float
    localparam int unsigned ExactW = 42;  // entry x 2^24, signed
    localparam int unsigned DeltaLowW = ExactW / 2;
    localparam int unsigned PieceW = ExactW / 3;
    localparam int unsigned SumW = ExactW + FracW + 2;
    localparam int unsigned SumLowW = 26;
    localparam int unsigned SumMidW = (SumW - SumLowW) / 2;
    localparam int unsigned SumHighW = SumW - SumLowW - SumMidW;
    localparam int unsigned FieldW = 64;
    // Inverse PQ scaling: m S / 2^24 is m times the significand of S, placed
    // by an exponent bias of E + 78 instead of the curve's 2^-44
    localparam logic [7:0] CurveBias = 8'(127 - 24 - FracW);

    typedef struct packed {
      logic               special;
      logic [ENTRY_W-1:0] entry0;
      logic [7:0]         bias;
      logic               negate;
    } side_t;

    function automatic logic [ExactW-1:0] exact_magnitude(input logic [14:0] entry);
      if (entry[14:10] == '0) begin
        return ExactW'(entry[9:0]);
      end
      return ExactW'({1'b1, entry[9:0]}) << (entry[14:10] - 5'd1);
    endfunction

    // Scaling fields beside the lookup, from the index stage to the entries
    logic scaling_q8;
    logic [15:0] scale_q8;
    logic [27:0] multiple_q8;

    if (SCALING) begin : g_scaling
      logic [EntryStage-IndexStage-1:0] scaling_q;
      logic [EntryStage-IndexStage-1:0][15:0] scale_q;
      logic [EntryStage-IndexStage-1:0][27:0] multiple_q;

      always_ff @(posedge clk) begin
        if (en) begin
          scaling_q[0]  <= address_q5.scaling;
          scale_q[0]    <= address_q5.scale;
          multiple_q[0] <= address_q5.raw[27:0];
          for (int s = 1; s <= EntryStage - IndexStage - 1; s++) begin
            scaling_q[s]  <= scaling_q[s-1];
            scale_q[s]    <= scale_q[s-1];
            multiple_q[s] <= multiple_q[s-1];
          end
        end
      end

      assign scaling_q8  = scaling_q[EntryStage-IndexStage-1];
      assign scale_q8    = scale_q[EntryStage-IndexStage-1];
      assign multiple_q8 = multiple_q[EntryStage-IndexStage-1];
    end else begin : g_no_scaling
      assign scaling_q8  = 1'b0;
      assign scale_q8    = '0;
      assign multiple_q8 = '0;
    end

    // Stage 9: entry magnitudes, and the difference in carry-save form. A
    // negative term is placed inverted and its +1 joins the sum: the first
    // entry's at bit 0, the second entry's as the carry in of the next stage.
    logic [ExactW-1:0] delta_sum_q;
    logic [ExactW-1:0] delta_carry_q;
    logic delta_one_q;
    logic [ExactW-1:0] start_q;
    logic start_one_q;
    logic [FracW-1:0] fraction_q9;
    side_t side_q9;

    always_ff @(posedge clk) begin
      if (en) begin
        logic [ExactW-1:0] magnitude0;
        logic [ExactW-1:0] magnitude1;
        logic sign0;
        logic sign1;
        logic [ExactW-1:0] high_term;
        logic [ExactW-1:0] low_term;
        magnitude0 = exact_magnitude(entry0_q[14:0]);
        magnitude1 = exact_magnitude(entry1_q[14:0]);
        sign0 = entry0_q[15];
        sign1 = entry1_q[15];
        fraction_q9 <= fraction_q8;
        side_q9.special <= entry0_q[14:10] == '1 || entry1_q[14:10] == '1;
        side_q9.entry0 <= entry0_q;
        side_q9.bias <= CurveBias;
        // The scaling is a difference of m with the sign of S from 0.
        if (scaling_q8) begin
          magnitude0 = '0;
          magnitude1 = ExactW'(multiple_q8);
          sign0 = 1'b0;
          sign1 = scale_q8[15];
          fraction_q9 <= FracW'({scale_q8[14:10] != '0, scale_q8[9:0]});
          side_q9.special <= scale_q8[14:10] == '1;
          side_q9.entry0 <= scale_q8;
          side_q9.bias <= (scale_q8[14:10] == '0 ? 8'd1 : 8'(scale_q8[14:10])) + 8'd78;
        end
        high_term = magnitude1 ^ {ExactW{sign1}};
        low_term  = magnitude0 ^ {ExactW{!sign0}};
        delta_sum_q <= high_term ^ low_term ^ ExactW'(!sign0);
        delta_carry_q <= ((high_term & low_term) | ((high_term ^ low_term) & ExactW'(!sign0))) << 1;
        delta_one_q <= sign1;
        start_q <= magnitude0 ^ {ExactW{sign0}};
        start_one_q <= sign0;
        side_q9.negate <= negate_q8;
      end
    end

    // Stage 10: low half of the difference
    logic [DeltaLowW-1:0] delta_low_q;
    logic delta_low_carry_q;
    logic [ExactW-1:DeltaLowW] delta_sum_q10;
    logic [ExactW-1:DeltaLowW] delta_carry_q10;
    logic [ExactW-1:0] start_q10;
    logic start_one_q10;
    logic [FracW-1:0] fraction_q10;
    side_t side_q10;

    always_ff @(posedge clk) begin
      if (en) begin
        {delta_low_carry_q, delta_low_q} <= (DeltaLowW + 1)'(delta_sum_q[DeltaLowW-1:0]) +
            (DeltaLowW + 1)'(delta_carry_q[DeltaLowW-1:0]) + (DeltaLowW + 1)'(delta_one_q);
        delta_sum_q10 <= delta_sum_q[ExactW-1:DeltaLowW];
        delta_carry_q10 <= delta_carry_q[ExactW-1:DeltaLowW];
        start_q10 <= start_q;
        start_one_q10 <= start_one_q;
        fraction_q10 <= fraction_q9;
        side_q10 <= side_q9;
      end
    end

    // Stage 11: high half of the difference
    logic [ExactW-1:0] delta_q;
    logic [ExactW-1:0] start_q11;
    logic start_one_q11;
    logic [FracW-1:0] fraction_q11;
    side_t side_q11;

    always_ff @(posedge clk) begin
      if (en) begin
        delta_q <= {
          delta_sum_q10 + delta_carry_q10 + (ExactW - DeltaLowW)'(delta_low_carry_q), delta_low_q
        };
        start_q11 <= start_q10;
        start_one_q11 <= start_one_q10;
        fraction_q11 <= fraction_q10;
        side_q11 <= side_q10;
      end
    end

    // Stage 12: partial products of the difference and the fraction, the
    // difference in three pieces with the top one signed
    logic [2:0][1:0][PieceW+FracHalfW-1:0] partial_q;
    logic [ExactW-1:0] start_q12;
    logic start_one_q12;
    side_t side_q12;

    for (genvar i = 0; i < 3; i++) begin : g_piece
      for (genvar j = 0; j < 2; j++) begin : g_part
        logic [PieceW+FracHalfW-1:0] product;

        afl_mul #(
            .A_WIDTH (PieceW),
            .B_WIDTH (FracHalfW),
            .A_SIGNED(i == 2)
        ) u_mul (
            .a      (delta_q[i*PieceW+:PieceW]),
            .b      (fraction_q11[j*FracHalfW+:FracHalfW]),
            .product(product)
        );

        always_ff @(posedge clk) begin
          if (en) begin
            partial_q[i][j] <= product;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (en) begin
        start_q12 <= start_q11;
        start_one_q12 <= start_one_q11;
        side_q12 <= side_q11;
      end
    end

    // Stage 13: carry-save sum of the start and the partial products, and the
    // low part of V. Its carries start above the bits that only the lowest
    // partial product reaches.
    logic [SumLowW-1:0] value_low_q;
    logic value_carry_q;
    logic [SumW-1:SumLowW] sum_first_q;
    logic [SumW-1:SumLowW] sum_second_q;
    side_t side_q13;

    function automatic logic [1:0][SumW-1:0] compress(
        input logic [SumW-1:0] a, input logic [SumW-1:0] b, input logic [SumW-1:0] c);
      logic [1:0][SumW-1:0] result;
      result[0] = a ^ b ^ c;
      result[1] = ((a & b) | (a & c) | (b & c)) << 1;
      return result;
    endfunction

    always_ff @(posedge clk) begin
      if (en) begin
        logic [7:0][SumW-1:0] term;
        logic [1:0][SumW-1:0] level1a;
        logic [1:0][SumW-1:0] level1b;
        logic [1:0][SumW-1:0] level2a;
        logic [1:0][SumW-1:0] level2b;
        logic [1:0][SumW-1:0] level3;
        logic [1:0][SumW-1:0] level4;
        for (int i = 0; i < 3; i++) begin
          for (int j = 0; j < 2; j++) begin
            logic [SumW-1:0] extended;
            extended = i == 2 ? SumW'($signed(partial_q[i][j])) : SumW'(partial_q[i][j]);
            term[2*i+j] = extended << (i * PieceW + j * FracHalfW);
          end
        end
        term[6] = SumW'($signed(start_q12)) << FracW;
        term[7] = SumW'(start_one_q12) << FracW;
        level1a = compress(term[0], term[1], term[2]);
        level1b = compress(term[3], term[4], term[5]);
        level2a = compress(level1a[0], level1a[1], level1b[0]);
        level2b = compress(level1b[1], term[6], term[7]);
        level3  = compress(level2a[0], level2a[1], level2b[0]);
        level4  = compress(level3[0], level3[1], level2b[1]);
        {value_carry_q, value_low_q} <= (SumLowW + 1)'(level4[0][SumLowW-1:0]) +
            (SumLowW + 1)'(level4[1][SumLowW-1:0]);
        sum_first_q <= level4[0][SumW-1:SumLowW];
        sum_second_q <= level4[1][SumW-1:SumLowW];
        side_q13 <= side_q12;
      end
    end

    // Stages 14 to 16: the middle and high parts of V, and -V = ~V + 1 one
    // part behind
    logic [SumMidW-1:0] value_mid_q;
    logic value_mid_carry_q;
    logic [SumLowW-1:0] value_low_q14;
    logic [SumLowW-1:0] negative_low_q;
    logic negative_carry_q;
    logic [SumW-1:SumW-SumHighW] sum_first_q14;
    logic [SumW-1:SumW-SumHighW] sum_second_q14;
    side_t side_q14;

    always_ff @(posedge clk) begin
      if (en) begin
        {value_mid_carry_q, value_mid_q} <= (SumMidW + 1)'(sum_first_q[SumLowW+:SumMidW]) +
            (SumMidW + 1)'(sum_second_q[SumLowW+:SumMidW]) + (SumMidW + 1)'(value_carry_q);
        {negative_carry_q, negative_low_q} <= {1'b0, ~value_low_q} + (SumLowW + 1)'(1);
        value_low_q14 <= value_low_q;
        sum_first_q14 <= sum_first_q[SumW-1:SumW-SumHighW];
        sum_second_q14 <= sum_second_q[SumW-1:SumW-SumHighW];
        side_q14 <= side_q13;
      end
    end

    logic [SumHighW-1:0] value_high_q;
    logic [SumMidW-1:0] value_mid_q15;
    logic [SumLowW-1:0] value_low_q15;
    logic [SumMidW-1:0] negative_mid_q;
    logic [SumLowW-1:0] negative_low_q15;
    logic negative_carry_q15;
    side_t side_q15;

    always_ff @(posedge clk) begin
      if (en) begin
        value_high_q <= sum_first_q14 + sum_second_q14 + SumHighW'(value_mid_carry_q);
        {negative_carry_q15, negative_mid_q} <= {1'b0, ~value_mid_q} +
            (SumMidW + 1)'(negative_carry_q);
        value_mid_q15 <= value_mid_q;
        value_low_q15 <= value_low_q14;
        negative_low_q15 <= negative_low_q;
        side_q15 <= side_q14;
      end
    end

    // Stage 16: magnitude at the top of a 64-bit field, and its nonzero bytes
    logic [FieldW-1:0] magnitude_q;
    logic [7:0] byte_set_q;
    logic sign_q16;
    side_t side_q16;

    always_ff @(posedge clk) begin
      if (en) begin
        logic [SumHighW-1:0] negative_high;
        logic [    SumW-1:0] absolute;
        logic [  FieldW-1:0] magnitude;
        negative_high = ~value_high_q + SumHighW'(negative_carry_q15);
        absolute = value_high_q[SumHighW-1] ? {negative_high, negative_mid_q, negative_low_q15} :
            {value_high_q, value_mid_q15, value_low_q15};
        magnitude = FieldW'(absolute) << (FieldW - SumW);
        magnitude_q <= magnitude;
        for (int b = 0; b < 8; b++) begin
          byte_set_q[b] <= magnitude[8*b+:8] != '0;
        end
        sign_q16 <= value_high_q[SumHighW-1];
        side_q16 <= side_q15;
      end
    end

    // Stage 17: coarse shift by whole bytes
    logic [FieldW-1:0] coarse_q;
    logic [2:0] lead_byte_q;
    logic zero_q17;
    logic sign_q17;
    side_t side_q17;

    always_ff @(posedge clk) begin
      if (en) begin
        logic [2:0] lead_byte;
        lead_byte = '0;
        for (int b = 1; b < 8; b++) begin
          if (byte_set_q[b]) begin
            lead_byte = 3'(b);
          end
        end
        coarse_q <= magnitude_q << {3'd7 - lead_byte, 3'd0};
        lead_byte_q <= lead_byte;
        zero_q17 <= byte_set_q == '0;
        sign_q17 <= sign_q16;
        side_q17 <= side_q16;
      end
    end

    // Stage 18: fine shift, exponent, round and sticky bits
    logic [7:0] exponent_q;
    logic [22:0] mantissa_q;
    logic round_q;
    logic sticky_q;
    logic zero_q18;
    logic sign_q18;
    // The bias has been spent.
    /* verilator lint_off UNUSEDSIGNAL */
    side_t side_q18;
    /* verilator lint_on UNUSEDSIGNAL */

    always_ff @(posedge clk) begin
      if (en) begin
        logic [2:0] lead_bit;
        // The leading one is dropped.
        /* verilator lint_off UNUSEDSIGNAL */
        logic [FieldW-1:0] normal;
        /* verilator lint_on UNUSEDSIGNAL */
        lead_bit = '0;
        for (int i = 1; i < 8; i++) begin
          if (coarse_q[FieldW-8+i]) begin
            lead_bit = 3'(i);
          end
        end
        normal = coarse_q << (3'd7 - lead_bit);
        exponent_q <= 8'({lead_byte_q, lead_bit}) - 8'(FieldW - SumW) + side_q17.bias;
        mantissa_q <= normal[FieldW-2-:23];
        round_q <= normal[FieldW-25];
        sticky_q <= normal[FieldW-26:0] != '0;
        zero_q18 <= zero_q17;
        sign_q18 <= sign_q17;
        side_q18 <= side_q17;
      end
    end

    // Stage 19: round to FP32 and mirror
    always_ff @(posedge clk) begin
      if (en) begin
        logic [30:0] magnitude;
        logic [31:0] result;
        magnitude = {exponent_q, mantissa_q};
        magnitude = magnitude + 31'(round_q && (sticky_q || magnitude[0]));
        result = zero_q18 ? '0 : {sign_q18, magnitude};
        if (side_q18.special) begin
          result = fp16_to_fp32(side_q18.entry0);
        end
        out_value <= {result[31] ^ side_q18.negate, result[30:0]};
      end
    end

  end else begin : g_fixed
    localparam int unsigned ShiftW = RESULT == LUT_RESULT_P ? 12 : 20;
    // P results carry eight more fraction bits than the entries.
    localparam int unsigned StartShift = RESULT == LUT_RESULT_P ? ShiftW + 8 : ShiftW;
    // Start, product and rounding half, signed
    localparam int unsigned SumW = StartShift + ENTRY_W + 2;
    localparam int unsigned StepW = SumW - ShiftW;
    localparam bit PqScaling = SCALING && ADDR == LUT_ADDR_LIGHT;
    localparam int unsigned MirrorW = PqScaling && StepW < 26 ? 27 : StepW + 1;
    localparam int unsigned MirrorStage = 13;
    localparam int unsigned LastStage = 19;

    // Stage 9: difference
    logic signed [16:0] delta_q;
    logic [ENTRY_W-1:0] entry0_q9;
    logic [FracW-1:0] fraction_q9;
    logic negate_q9;

    always_ff @(posedge clk) begin
      if (en) begin
        delta_q <= $signed({1'b0, entry1_q}) - $signed({1'b0, entry0_q});
        entry0_q9 <= entry0_q;
        fraction_q9 <= fraction_q8;
        negate_q9 <= negate_q8;
      end
    end

    // Stage 10: partial products of the difference and the fraction halves
    logic [16+FracHalfW:0] low;
    logic [16+FracHalfW:0] high;
    logic [16+FracHalfW:0] low_q;
    logic [16+FracHalfW:0] high_q;
    logic [ENTRY_W-1:0] entry0_q10;
    logic negate_q10;

    afl_mul #(
        .A_WIDTH (17),
        .B_WIDTH (FracHalfW),
        .A_SIGNED(1'b1)
    ) u_low (
        .a      (delta_q),
        .b      (fraction_q9[FracHalfW-1:0]),
        .product(low)
    );

    afl_mul #(
        .A_WIDTH (17),
        .B_WIDTH (FracHalfW),
        .A_SIGNED(1'b1)
    ) u_high (
        .a      (delta_q),
        .b      (fraction_q9[FracW-1:FracHalfW]),
        .product(high)
    );

    always_ff @(posedge clk) begin
      if (en) begin
        low_q <= low;
        high_q <= high;
        entry0_q10 <= entry0_q9;
        negate_q10 <= negate_q9;
      end
    end

    // Stage 11: carry-save sum of the start, the partial products and the
    // rounding half of the step, and the bits below the start added
    logic [SumW-1:StartShift] first_q;
    logic [SumW-1:StartShift] second_q;
    logic [StartShift-1:0] low_q11;
    logic low_carry_q;
    logic negate_q11;

    always_ff @(posedge clk) begin
      if (en) begin
        logic [SumW-1:0] low_term;
        logic [SumW-1:0] high_term;
        logic [SumW-1:0] start_term;
        logic [SumW-1:0] half_term;
        logic [SumW-1:0] sum1;
        logic [SumW-1:0] carry1;
        logic [SumW-1:0] sum2;
        logic [SumW-1:0] carry2;
        low_term = SumW'($signed(low_q));
        high_term = SumW'($signed(high_q)) << FracHalfW;
        start_term = SumW'(entry0_q10) << StartShift;
        half_term = SumW'(1) << (ShiftW - 1);
        sum1 = low_term ^ high_term ^ start_term;
        carry1 = ((low_term & high_term) | (low_term & start_term) | (high_term & start_term)) << 1;
        sum2 = sum1 ^ carry1 ^ half_term;
        carry2 = ((sum1 & carry1) | (sum1 & half_term) | (carry1 & half_term)) << 1;
        {low_carry_q, low_q11} <= (StartShift + 1)'(sum2[StartShift-1:0]) +
            (StartShift + 1)'(carry2[StartShift-1:0]);
        first_q <= sum2[SumW-1:StartShift];
        second_q <= carry2[SumW-1:StartShift];
        negate_q11 <= negate_q10;
      end
    end

    // Stage 12: step and start
    logic signed [StepW-1:0] value_q;
    logic negate_q12;

    always_ff @(posedge clk) begin
      if (en) begin
        // Only the bits above the fraction of the step are read.
        /* verilator lint_off UNUSEDSIGNAL */
        logic [SumW-1:0] total;
        /* verilator lint_on UNUSEDSIGNAL */
        total = {first_q + second_q + (SumW - StartShift)'(low_carry_q), low_q11};
        value_q <= total[SumW-1:ShiftW];
        negate_q12 <= negate_q11;
      end
    end

    // PQ scaling: p = floor(U / 256), or 2^24 at the end, beside the lookup
    logic scaling_q12;
    logic signed [MirrorW-1:0] direct_q12;

    if (PqScaling) begin : g_scaling
      localparam int unsigned Stages = MirrorStage - 1 - IndexStage;
      logic [Stages-1:0] scaling_q;
      logic [Stages-1:0][24:0] direct_q;

      always_ff @(posedge clk) begin
        if (en) begin
          scaling_q <= {scaling_q[Stages-2:0], address_q5.scaling};
          direct_q <= {
            direct_q[Stages-2:0], address_q5.at_end ? 25'h100_0000 : {1'b0, address_q5.raw[31:8]}
          };
        end
      end

      assign scaling_q12 = scaling_q[Stages-1];
      assign direct_q12  = MirrorW'(direct_q[Stages-1]);
    end else begin : g_no_scaling
      assign scaling_q12 = 1'b0;
      assign direct_q12  = '0;
    end

    // Stage 13: mirror, then wait for the FP32 results
    logic signed [MirrorW-1:0] mirror_q[LastStage-MirrorStage+1];

    always_ff @(posedge clk) begin
      if (en) begin
        logic signed [MirrorW-1:0] value;
        value = scaling_q12 ? direct_q12 : MirrorW'(value_q);
        mirror_q[0] <= negate_q12 ? -value : value;
        for (int s = 1; s <= LastStage - MirrorStage; s++) begin
          mirror_q[s] <= mirror_q[s-1];
        end
      end
    end

    assign out_value = 32'(mirror_q[LastStage-MirrorStage]);
  end

endmodule
