// OETF lane: the output transfer curve, from the FP16 OCSC0 result to 16-bit
// codes. Small values are first set to zero by the noise threshold. A mirrored
// negative input gives a negative lookup, which is saturated to 0 like any
// code outside [0, 65535] before OCSC1 and the item take it.
module afl_out_oetf
  import afl_pkg::*;
  import afl_out_pkg::*;
  import afl_color_pkg::*;
(
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    input  logic                                                        en,
    input  logic                                                        enable,
    // Only the LUT settings and the threshold are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  afl_oetf_cfg_t                                               oetf_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              [   31:0]                                 norm,
           afl_tbl_wr_if.sink                                           tbl,
    input  afl_drain_t                                                  in_item,
    output afl_drain_t                                                  out_item,
    output logic              [PPC-1:0][2:0][afl_color_pkg::CODE_W-1:0] out_code
);

  // A LUT lane between the threshold stage and the saturation stage
  if (LUT_LATENCY + 2 != OETF_LATENCY) begin : g_latency_check
    $error("OETF latency differs from OETF_LATENCY");
  end

  // Stage 1: threshold and widening. The threshold is a job constant and
  // is registered once more from the settings.
  logic [PPC-1:0][2:0][31:0] light_q;
  logic [14:0] threshold_q;

  always_ff @(posedge clk) begin
    threshold_q <= noise_threshold_fp16(oetf_cfg.noise_threshold);
  end

  always_ff @(posedge clk) begin
    if (en) begin
      for (int lane = 0; lane < PPC; lane++) begin
        for (int c = 0; c < 3; c++) begin
          logic [15:0] value;
          value = in_item.pixel[lane].color[c];
          light_q[lane][c] <= value[14:0] < threshold_q ? '0 : fp16_to_fp32(value);
        end
      end
    end
  end

  // Curve and lanes
  afl_curve_hdr_t [2:0] header;
  logic [PPC-1:0][2:0][7:0][5:0] rd_addr;
  logic [PPC-1:0][2:0][7:0][ENTRY_W-1:0] rd_data;
  logic [PPC-1:0][2:0][ENTRY_W-1:0] end_entry;
  // Codes are 17-bit signed at most.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PPC-1:0][2:0][31:0] looked_up;
  /* verilator lint_on UNUSEDSIGNAL */

  afl_lut_table #(
      .TABLE    (TABLE_OETF),
      .LANES    (PPC),
      .INTERVALS(512)
  ) u_table (
      .clk      (clk),
      .rst_n    (rst_n),
      .tbl      (tbl),
      .header   (header),
      .rd_en    (en),
      .rd_addr  (rd_addr),
      .rd_data  (rd_data),
      .end_entry(end_entry)
  );

  // Every lookup takes its own copy of the settings, because the
  // normalization feeds the first products of each lane. keep holds the
  // copies apart through synthesis.
  for (genvar lane = 0; lane < PPC; lane++) begin : g_lane
    for (genvar c = 0; c < 3; c++) begin : g_channel
      (* keep *) logic [31:0] norm_q;
      (* keep *) logic [3:0] mode_q;
      afl_lut_set_t lut_set;

      always_ff @(posedge clk) begin
        norm_q <= norm;
        mode_q <= {
          oetf_cfg.mirror, oetf_cfg.interp, oetf_cfg.lut_mode == 2'd1, oetf_cfg.direct_round
        };
      end

      always_comb begin
        lut_set = '0;
        {lut_set.mirror, lut_set.interp, lut_set.direct, lut_set.direct_round} = mode_q;
        lut_set.last = 11'd512;
        lut_set.norm = norm_q;
      end

      afl_lut_lane #(
          .ADDR     (LUT_ADDR_LIGHT),
          .RESULT   (LUT_RESULT_CODE),
          .INTERVALS(512)
      ) u_lane (
          .clk      (clk),
          .en       (en),
          .in_value (light_q[lane][c]),
          .set      (lut_set),
          .header   (header[c]),
          .rd_addr  (rd_addr[lane][c]),
          .rd_data  (rd_data[lane][c]),
          .end_entry(end_entry[lane][c]),
          .out_value(looked_up[lane][c])
      );
    end
  end

  // Item beside the lanes, then the enable picks codes or the FP16 input
  afl_drain_t item_q;
  logic enable_q;

  afl_delay #(
      .WIDTH($bits(afl_drain_t) + 1),
      .DEPTH(OETF_LATENCY - 1)
  ) u_item (
      .clk     (clk),
      .enable  (en),
      .in_data ({in_item, enable}),
      .out_data({item_q, enable_q})
  );

  always_ff @(posedge clk) begin
    if (en) begin
      out_item <= item_q;
      for (int lane = 0; lane < PPC; lane++) begin
        for (int c = 0; c < 3; c++) begin
          logic signed [afl_color_pkg::CODE_W-1:0] code;
          logic [15:0] saturated;
          code = afl_color_pkg::CODE_W'($signed(looked_up[lane][c]));
          saturated = code < 0 ? '0 : code > 65535 ? 16'hFFFF : 16'(code);
          out_code[lane][c] <= enable_q ? afl_color_pkg::CODE_W'(saturated) :
              afl_color_pkg::CODE_W'(item_q.pixel[lane].color[c]);
          if (enable_q) begin
            out_item.pixel[lane].color[c] <= saturated;
          end
        end
      end
    end
  end

endmodule
