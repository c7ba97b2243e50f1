// Tone map of one pixel: I through the slot's tone curve, and Ct and Cp scaled
// by a color-correction factor. The factor comes from the ratio of the mapped
// and original I, weighted per tone region and blended across the gaps
// between regions. All of it runs at a fixed latency, TONE_LATENCY, whether
// the stage is enabled or not. Only the slot index travels with the item, and
// the region settings are read from the job's registered slot settings a
// clock before the stage that uses them.
module afl_in_color_tone
  import afl_pkg::*;
  import afl_color_pkg::*;
(
    input logic clk,
    input logic en,
    input logic enable,
    // The reserved fields are not read.
    /* verilator lint_off UNUSEDSIGNAL */
    input afl_tm_cfg_t tone,
    input afl_tm_cfg_t [NUM_SLOTS-1:0] slot_tone,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [$clog2(NUM_SLOTS)-1:0] slot,
    input logic [1:0][24:0] gap_inverse,  // floor(2^24 / d) of the two gaps
    input afl_curve_hdr_t header,
    input logic [2:0][P_W-1:0] in_value,
    // Tone curve copy
    output logic [7:0][6:0] rd_addr,
    input logic [7:0][ENTRY_W-1:0] rd_data,
    input logic [ENTRY_W-1:0] end_entry,
    output logic [2:0][P_W-1:0] out_value
);

  localparam int unsigned QuotientLatency = 19;
  localparam int unsigned FactorStart = LUT_LATENCY + 1 + QuotientLatency;
  localparam int unsigned Latency = FactorStart + 11;
  localparam int unsigned MappedDelay = Latency - 2 - LUT_LATENCY;

  if (Latency != TONE_LATENCY) begin : g_latency_check
    $error("tone map latency differs from TONE_LATENCY");
  end
  localparam logic [23:0] TopValue = 24'hFF_FFFF;
  localparam logic [16:0] RatioOne = 17'h1_0000;
  localparam logic [16:0] RatioMax = 17'h1_FFFF;

  typedef enum logic [2:0] {
    PICK_LOW,
    PICK_LOW_MID,
    PICK_MID,
    PICK_MID_HIGH,
    PICK_HIGH
  } pick_e;

  localparam int unsigned SlotIndexW = $clog2(NUM_SLOTS);

  typedef struct packed {
    logic                  enable;
    logic [2:0][P_W-1:0]   value;
    logic [SlotIndexW-1:0] slot;
    pick_e                 pick;
    logic [15:0]           blend;
  } item_t;

  // Tone curve
  afl_lut_set_t curve_set;
  // The curve gives 0 to 2^24, so only the sign and the low bits are read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] mapped;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    curve_set = '0;
    curve_set.interp = tone.interp;
    curve_set.last = last_index(tone.valid_entries, 11'd1024);
  end

  afl_lut_lane #(
      .ADDR     (LUT_ADDR_CODE24),
      .RESULT   (LUT_RESULT_P),
      .INTERVALS(1024)
  ) u_curve (
      .clk      (clk),
      .en       (en),
      .in_value (32'($signed(in_value[1]))),
      .set      (curve_set),
      .header   (header),
      .rd_addr  (rd_addr),
      .rd_data  (rd_data),
      .end_entry(end_entry),
      .out_value(mapped)
  );

  // Stage 1: clamp I, choose the region and the gap of the blend weight
  item_t item_q[Latency-1];
  logic [23:0] clamped_q[FactorStart];
  logic [16:0] gap_q;
  logic [24:0] inverse_q;

  always_ff @(posedge clk) begin
    if (en) begin
      logic [P_W-1:0] intensity;
      logic [13:0] x;
      logic [23:0] clamped;
      intensity = in_value[1];
      clamped = intensity[P_W-1] ? '0 : intensity[P_W-2:24] != '0 ? TopValue : intensity[23:0];
      x = clamped[23:10];
      if (16'(x) < tone.mt_start) begin
        gap_q <= 17'(x) - 17'(tone.lt_end);
        inverse_q <= gap_inverse[0];
      end else begin
        gap_q <= 17'(x) - 17'(tone.mt_end);
        inverse_q <= gap_inverse[1];
      end
      item_q[0].enable <= enable;
      item_q[0].value  <= in_value;
      item_q[0].slot   <= slot;
      if (16'(x) <= tone.lt_end) begin
        item_q[0].pick <= PICK_LOW;
      end else if (16'(x) < tone.mt_start) begin
        item_q[0].pick <= PICK_LOW_MID;
      end else if (16'(x) <= tone.mt_end) begin
        item_q[0].pick <= PICK_MID;
      end else if (16'(x) < tone.ht_start) begin
        item_q[0].pick <= PICK_MID_HIGH;
      end else begin
        item_q[0].pick <= PICK_HIGH;
      end
      item_q[0].blend <= '0;
      clamped_q[0] <= clamped;
    end
  end

  // Stages 2 and 3: blend weight, (gap * inverse) >> 8, from two partial
  // products. Only bits 8 to 23 of the product are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [32:0] weight_low;
  logic [25:0] weight_high;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [15:0] weight_low_q;
  logic [ 7:0] weight_high_q;

  afl_mul #(
      .A_WIDTH(17),
      .B_WIDTH(16)
  ) u_weight_low (
      .a      (gap_q),
      .b      (inverse_q[15:0]),
      .product(weight_low)
  );

  afl_mul #(
      .A_WIDTH(17),
      .B_WIDTH(9)
  ) u_weight_high (
      .a      (gap_q),
      .b      (inverse_q[24:16]),
      .product(weight_high)
  );

  always_ff @(posedge clk) begin
    if (en) begin
      for (int s = 1; s < Latency - 1; s++) begin
        item_q[s] <= item_q[s-1];
      end
      weight_low_q <= weight_low[23:8];
      weight_high_q <= weight_high[7:0];
      item_q[2].blend <= weight_low_q + {weight_high_q, 8'd0};
      for (int s = 1; s < FactorStart; s++) begin
        clamped_q[s] <= clamped_q[s-1];
      end
    end
  end

  // Stage LUT_LATENCY + 1: ratio operands
  localparam int unsigned RatioStage = LUT_LATENCY;
  logic [23:0] mapped_value;
  logic [23:0] original;
  logic [23:0] numerator_q;
  logic [23:0] denominator_q;
  logic [16:0] fixed_ratio_q;
  logic fixed_q;

  assign mapped_value = mapped[31] ? '0 : mapped[23:0];
  assign original = clamped_q[RatioStage-1];

  always_ff @(posedge clk) begin
    if (en) begin
      logic [23:0] larger;
      logic [23:0] smaller;
      larger  = mapped_value > original ? mapped_value : original;
      smaller = mapped_value > original ? original : mapped_value;
      fixed_q <= 1'b0;
      fixed_ratio_q <= RatioOne;
      numerator_q <= mapped_value;
      denominator_q <= larger;
      case (slot_tone[item_q[RatioStage-1].slot].cc_mode)
        2'd0: begin
          numerator_q <= smaller;
          fixed_q <= larger == '0;
        end
        2'd1: fixed_q <= larger == '0;
        2'd2: begin
          denominator_q <= original;
          fixed_q <= original == '0;
          fixed_ratio_q <= mapped_value == '0 ? RatioOne : RatioMax;
        end
        default: fixed_q <= 1'b1;
      endcase
    end
  end

  logic [16:0] quotient;
  logic [QuotientLatency-1:0] fixed_pipe_q;
  logic [QuotientLatency-1:0][16:0] fixed_ratio_pipe_q;
  logic [23:0] mapped_pipe_q[MappedDelay+1];

  afl_quotient #(
      .W(24)
  ) u_quotient (
      .clk     (clk),
      .en      (en),
      .dividend(numerator_q),
      .divisor (denominator_q),
      .quotient(quotient)
  );

  always_ff @(posedge clk) begin
    if (en) begin
      fixed_pipe_q <= {fixed_pipe_q[QuotientLatency-2:0], fixed_q};
      fixed_ratio_pipe_q <= {fixed_ratio_pipe_q[QuotientLatency-2:0], fixed_ratio_q};
      mapped_pipe_q[0] <= mapped_value;
      for (int s = 1; s <= MappedDelay; s++) begin
        mapped_pipe_q[s] <= mapped_pipe_q[s-1];
      end
    end
  end

  // Region settings of the item's slot, a clock ahead of their stage. They
  // are equal in every lane, and keep stops synthesis from merging the lanes'
  // registers into one that drives the products of all four.
  (* keep *) logic [2:0][7:0] threshold_q;
  (* keep *) logic [2:0][8:0] weight0_q;
  (* keep *) logic [2:0][8:0] weight1_q;

  always_ff @(posedge clk) begin
    if (en) begin
      // Only the weights and thresholds are read here.
      /* verilator lint_off UNUSEDSIGNAL */
      afl_tm_region_t [2:0] next_region;
      afl_tm_region_t [2:0] region;
      /* verilator lint_on UNUSEDSIGNAL */
      next_region = {
        slot_tone[item_q[FactorStart-2].slot].ht,
        slot_tone[item_q[FactorStart-2].slot].mt,
        slot_tone[item_q[FactorStart-2].slot].lt
      };
      region = {
        slot_tone[item_q[FactorStart-1].slot].ht,
        slot_tone[item_q[FactorStart-1].slot].mt,
        slot_tone[item_q[FactorStart-1].slot].lt
      };
      for (int r = 0; r < 3; r++) begin
        threshold_q[r] <= next_region[r].threshold;
        weight0_q[r]   <= region[r].weight0;
        weight1_q[r]   <= region[r].weight1;
      end
    end
  end

  // Factor stage 1: the ratio and its excess over each region's threshold
  logic [16:0] ratio;
  logic [16:0] ratio_q;
  logic [2:0][16:0] excess_q;

  assign ratio = fixed_pipe_q[QuotientLatency-1] ? fixed_ratio_pipe_q[QuotientLatency-1] : quotient;

  always_ff @(posedge clk) begin
    if (en) begin
      ratio_q <= ratio;
      for (int r = 0; r < 3; r++) begin
        logic [16:0] threshold;
        threshold = {1'b0, threshold_q[r], 8'd0};
        excess_q[r] <= ratio > threshold ? ratio - threshold : '0;
      end
    end
  end

  // Factor stage 2: region products, ratio and excess in a 9-bit and an
  // 8-bit part
  logic [2:0][1:0][17:0] linear;
  logic [2:0][1:0][17:0] nonlinear;
  logic [2:0][1:0][17:0] linear_q;
  logic [2:0][1:0][17:0] nonlinear_q;

  for (genvar r = 0; r < 3; r++) begin : g_region
    for (genvar part = 0; part < 2; part++) begin : g_part
      localparam int unsigned PartW = part == 0 ? 9 : 8;
      localparam int unsigned PartLow = part == 0 ? 0 : 9;

      logic [8+PartW:0] linear_part;
      logic [8+PartW:0] nonlinear_part;

      afl_mul #(
          .A_WIDTH(9),
          .B_WIDTH(PartW)
      ) u_linear (
          .a      (weight0_q[r]),
          .b      (ratio_q[PartLow+:PartW]),
          .product(linear_part)
      );

      afl_mul #(
          .A_WIDTH(9),
          .B_WIDTH(PartW)
      ) u_nonlinear (
          .a      (weight1_q[r]),
          .b      (excess_q[r][PartLow+:PartW]),
          .product(nonlinear_part)
      );

      assign linear[r][part] = 18'(linear_part);
      assign nonlinear[r][part] = 18'(nonlinear_part);
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      linear_q <= linear;
      nonlinear_q <= nonlinear;
    end
  end

  // Factor stage 3: region factors
  logic [2:0][18:0] factor_q;

  always_ff @(posedge clk) begin
    if (en) begin
      for (int r = 0; r < 3; r++) begin
        logic [26:0] sum;
        sum = 27'(linear_q[r][0]) + (27'(linear_q[r][1]) << 9) + 27'(nonlinear_q[r][0]) +
            (27'(nonlinear_q[r][1]) << 9) + 27'd128;
        factor_q[r] <= 19'(sum >> 8);
      end
    end
  end

  // Factor stage 4: the two factors of the blend and their difference, zero
  // outside the gaps
  logic [18:0] start_q;
  logic signed [19:0] difference_q;
  logic [15:0] blend_q;

  always_ff @(posedge clk) begin
    if (en) begin
      // Each step reads only some of the item's fields.
      /* verilator lint_off UNUSEDSIGNAL */
      item_t item;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [18:0] first;
      logic [18:0] second;
      item = item_q[FactorStart+2];
      first = item.pick == PICK_LOW || item.pick == PICK_LOW_MID ? factor_q[0] :
          item.pick == PICK_HIGH ? factor_q[2] : factor_q[1];
      second = item.pick == PICK_LOW_MID ? factor_q[1] : factor_q[2];
      start_q <= first;
      blend_q <= item.blend;
      if (item.pick == PICK_LOW_MID || item.pick == PICK_MID_HIGH) begin
        difference_q <= $signed({1'b0, second}) - $signed({1'b0, first});
      end else begin
        difference_q <= '0;
      end
    end
  end

  // Factor stage 5: blend partial products, difference in 10-bit halves
  logic [25:0] step_low;
  logic [25:0] step_high;
  logic [25:0] step_low_q;
  logic signed [25:0] step_high_q;
  logic [18:0] start_q5;

  afl_mul #(
      .A_WIDTH(10),
      .B_WIDTH(16)
  ) u_step_low (
      .a      (difference_q[9:0]),
      .b      (blend_q),
      .product(step_low)
  );

  afl_mul #(
      .A_WIDTH (10),
      .B_WIDTH (16),
      .A_SIGNED(1'b1)
  ) u_step_high (
      .a      (difference_q[19:10]),
      .b      (blend_q),
      .product(step_high)
  );

  always_ff @(posedge clk) begin
    if (en) begin
      step_low_q  <= step_low;
      step_high_q <= step_high;
      start_q5    <= start_q;
    end
  end

  // Factor stage 6: the step's low 16 bits with the rounding half give a
  // carry, and its upper bits are summed beside them
  logic [ 1:0] step_carry_q;
  logic [18:0] step_upper_q;
  logic [18:0] start_q6;

  always_ff @(posedge clk) begin
    if (en) begin
      // Only the carry out of the low 16 bits is kept.
      /* verilator lint_off UNUSEDSIGNAL */
      logic [17:0] low;
      /* verilator lint_on UNUSEDSIGNAL */
      low = 18'({step_high_q[5:0], 10'd0}) + 18'(step_low_q[15:0]) + 18'd32768;
      step_carry_q <= low[17:16];
      step_upper_q <= 19'(step_high_q >>> 6) + 19'(step_low_q[25:16]);
      start_q6 <= start_q5;
    end
  end

  // Factor stage 7: blended factor, a copy for each chroma component
  (* keep *) logic [1:0][18:0] factor;

  always_ff @(posedge clk) begin
    if (en) begin
      for (int k = 0; k < 2; k++) begin
        factor[k] <= start_q6 + step_upper_q + 19'(step_carry_q);
      end
    end
  end

  // Chroma stage 1: partial products of 14-bit chroma halves and the factor's
  // 10-bit and 9-bit parts
  localparam int unsigned ChromaHalfW = P_W / 2;
  localparam int unsigned RoundedW = P_W + 3;  // (chroma * factor + 2^15) >>> 16

  logic [1:0][1:0][ChromaHalfW+9:0] chroma_low;  // chroma half, factor[9:0]
  logic [1:0][1:0][ChromaHalfW+8:0] chroma_high;  // chroma half, factor[18:10]
  logic [1:0][1:0][ChromaHalfW+9:0] chroma_low_q;
  logic [1:0][1:0][ChromaHalfW+8:0] chroma_high_q;

  for (genvar k = 0; k < 2; k++) begin : g_chroma
    logic [P_W-1:0] chroma;

    assign chroma = item_q[FactorStart+6].value[k==0?0 : 2];

    for (genvar h = 0; h < 2; h++) begin : g_half
      afl_mul #(
          .A_WIDTH (ChromaHalfW),
          .B_WIDTH (10),
          .A_SIGNED(h == 1)
      ) u_low (
          .a      (chroma[h*ChromaHalfW+:ChromaHalfW]),
          .b      (factor[k][9:0]),
          .product(chroma_low[k][h])
      );

      afl_mul #(
          .A_WIDTH (ChromaHalfW),
          .B_WIDTH (9),
          .A_SIGNED(h == 1)
      ) u_high (
          .a      (chroma[h*ChromaHalfW+:ChromaHalfW]),
          .b      (factor[k][18:10]),
          .product(chroma_high[k][h])
      );
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      chroma_low_q  <= chroma_low;
      chroma_high_q <= chroma_high;
    end
  end

  // Chroma stage 2: carry of the low 16 bits with the rounding half, and the
  // sum of the bits above them
  logic [1:0][1:0] chroma_carry_q;
  logic [1:0][RoundedW-1:0] chroma_upper_q;

  always_ff @(posedge clk) begin
    if (en) begin
      for (int k = 0; k < 2; k++) begin
        logic [ChromaHalfW+9:0] low_low;
        logic [ChromaHalfW+8:0] low_high;
        logic signed [ChromaHalfW+9:0] high_low;
        logic signed [ChromaHalfW+8:0] high_high;
        /* verilator lint_off UNUSEDSIGNAL */
        logic [17:0] low;
        /* verilator lint_on UNUSEDSIGNAL */
        low_low = chroma_low_q[k][0];
        low_high = chroma_high_q[k][0];
        high_low = chroma_low_q[k][1];
        high_high = chroma_high_q[k][1];
        low = 18'(low_low[15:0]) + 18'({low_high[5:0], 10'd0}) + 18'({high_low[1:0], 14'd0}) +
            18'd32768;
        chroma_carry_q[k] <= low[17:16];
        chroma_upper_q[k] <= RoundedW'(low_low[ChromaHalfW+9:16]) +
            RoundedW'(low_high[ChromaHalfW+8:6]) + RoundedW'(high_low >>> 2) +
            (RoundedW'(high_high) << 8);
      end
    end
  end

  // Chroma stage 3: rounded products
  logic [1:0][RoundedW-1:0] chroma_q;

  always_ff @(posedge clk) begin
    if (en) begin
      for (int k = 0; k < 2; k++) begin
        chroma_q[k] <= chroma_upper_q[k] + RoundedW'(chroma_carry_q[k]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      /* verilator lint_off UNUSEDSIGNAL */
      item_t item;
      /* verilator lint_on UNUSEDSIGNAL */
      item = item_q[Latency-2];
      out_value <= item.value;
      if (item.enable) begin
        out_value[1] <= P_W'(mapped_pipe_q[MappedDelay]);
        for (int k = 0; k < 2; k++) begin
          logic [P_W-1:0] saturated;
          logic [RoundedW-P_W-1:0] above;
          logic negative;
          // Out of range when the bits above the result's sign differ from the sign
          negative = chroma_q[k][RoundedW-1];
          above = chroma_q[k][RoundedW-2:P_W-1];
          if (!negative && above != '0) begin
            saturated = {1'b0, {(P_W - 1) {1'b1}}};
          end else if (negative && above != '1) begin
            saturated = {1'b1, {(P_W - 1) {1'b0}}};
          end else begin
            saturated = chroma_q[k][P_W-1:0];
          end
          out_value[k==0?0 : 2] <= saturated;
        end
      end
    end
  end

endmodule
