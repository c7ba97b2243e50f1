// Output color and formatter. Drained quads pass OCSC0, the OETF lane and
// OCSC1 (each enabled or bypassed with the same latency), then the output
// hub picks the stage that feeds the formatter and the one that feeds TNR.
// The formatter keeps alpha bytes for DESTINATION fill, converts to the output codes,
// downsamples the chroma of YUV outputs, packs each plane and sends them to
// the write DMA as word segments at the addresses given by the output flips
// and transpose. All stages move on one enable, held only by the segment
// emitter and the TNR tap.
module afl_out_color
  import afl_pkg::*;
  import afl_out_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
          afl_cfg_if.unit         cfg,
          afl_stream_if.sink      drain_in,
          afl_wr_client_if.client out_wr,
          afl_stream_if.source    tnr_tap,
          afl_tbl_wr_if.sink      tbl,
          afl_status_if.out_color status
);

  localparam int unsigned HubStage = COLOR_LATENCY;
  localparam int unsigned QuantStage = HubStage + 1;
  localparam int unsigned ChromaStage = HubStage + QUANT_LATENCY;
  localparam int unsigned LastStage = PIPE_LATENCY - 1;

  // Stream ends, also seen by the bound checker
  logic drain_valid;
  logic drain_ready;
  afl_drain_t drain_data;
  logic seg_valid;
  logic seg_ready;
  afl_wr_seg_t seg_data;
  logic tap_valid;
  logic tap_ready;
  afl_tnr_tap_t tap_data;
  logic tile_drained;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic fence_done;
  /* verilator lint_on UNUSEDSIGNAL */

  assign drain_valid = drain_in.valid;
  assign drain_data = drain_in.data;
  assign drain_in.ready = drain_ready;
  assign out_wr.seg_valid = seg_valid;
  assign out_wr.seg = seg_data;
  assign seg_ready = out_wr.seg_ready;
  assign fence_done = out_wr.fence_done;
  assign tnr_tap.valid = tap_valid;
  assign tnr_tap.data = tap_data;
  assign tap_ready = tnr_tap.ready;
  assign status.tile_drained = tile_drained;

  // Job settings
  /* verilator lint_off UNUSEDSIGNAL */
  afl_out_cfg_t out_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic tap_on;
  logic keep_alpha;
  logic wide;
  afl_out_fmt_t fmt_q;
  afl_coord_t memory_last_x_q;
  afl_coord_t memory_last_y_q;
  logic pair_x_phase_q;
  logic pair_y_phase_q;

  // The settings are registered where they enter, so that no configuration
  // port drives arithmetic or addresses. They hold still for the whole job,
  // and the first quad of a job is drained long after job_start.
  always_ff @(posedge clk) begin
    out_cfg <= cfg.cfg.out;
    tap_on  <= HAS_TNR && cfg.cfg.tnr.ctrl.enable;
  end

  assign keep_alpha = out_cfg.alpha.fill_mode == ALPHA_FILL_DESTINATION;
  assign wide = is_wide_format(out_cfg.fmt.pixel_format);

  // The output image is given in composition coordinates and lies
  // transposed in memory. A flipped memory axis of odd length starts its
  // chroma pairs on odd composition coordinates.
  always_ff @(posedge clk) begin
    fmt_q <= out_format(out_cfg.fmt.pixel_format);
    memory_last_x_q <= out_cfg.ctrl.transpose ? out_cfg.img_height : out_cfg.img_width;
    memory_last_y_q <= out_cfg.ctrl.transpose ? out_cfg.img_width : out_cfg.img_height;
    pair_x_phase_q <= out_cfg.ctrl.flip_x &&
        !(out_cfg.ctrl.transpose ? out_cfg.img_height[0] : out_cfg.img_width[0]);
    pair_y_phase_q <= out_cfg.ctrl.flip_y &&
        !(out_cfg.ctrl.transpose ? out_cfg.img_width[0] : out_cfg.img_height[0]);
  end

  // Input
  logic in_valid;
  afl_drain_t in_item;
  logic en;

  afl_skid #(
      .WIDTH($bits(afl_drain_t))
  ) u_in_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (drain_valid),
      .in_ready (drain_ready),
      .in_data  (drain_data),
      .out_valid(in_valid),
      .out_ready(en),
      .out_data (in_item)
  );

  // Stage valids
  logic [PIPE_LATENCY-1:0] valid_q;
  logic item_take;
  logic tap_push;
  logic tap_ready_in;

  assign tap_push = valid_q[HubStage] && tap_on;
  assign en = (!valid_q[LastStage] || item_take) && (!tap_push || tap_ready_in);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (en) begin
      valid_q <= {valid_q[PIPE_LATENCY-2:0], in_valid};
    end
  end

  // Color stages
  afl_drain_t ocsc0_item;
  afl_drain_t oetf_item;
  afl_drain_t ocsc1_item;

  afl_fp16_warn_t ocsc0_warn;
  logic [PPC-1:0][2:0][afl_color_pkg::CODE_W-1:0] oetf_code;

  afl_out_ocsc0 u_ocsc0 (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (en),
      .enable   (out_cfg.ctrl.ocsc0_en),
      .matrix   (out_cfg.ocsc0),
      .fp16_mode(out_cfg.ctrl.fp16_mode),
      .in_valid (in_valid),
      .in_item  (in_item),
      .out_item (ocsc0_item),
      .warn     (ocsc0_warn)
  );

  afl_out_oetf u_oetf (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (en),
      .enable  (out_cfg.ctrl.oetf_en),
      .oetf_cfg(out_cfg.oetf),
      .norm    (out_cfg.oetf_fp_norm),
      .tbl     (tbl),
      .in_item (ocsc0_item),
      .out_item(oetf_item),
      .out_code(oetf_code)
  );

  afl_out_ocsc1 u_ocsc1 (
      .clk     (clk),
      .en      (en),
      .enable  (out_cfg.ctrl.ocsc1_en),
      .matrix  (out_cfg.ocsc1),
      .in_item (oetf_item),
      .in_code (oetf_code),
      .out_item(ocsc1_item)
  );

  // Earlier stage results, aligned with OCSC1
  afl_out_rgb_t ocsc0_rgb;
  afl_out_rgb_t oetf_rgb;
  afl_out_rgb_t ocsc1_rgb;
  afl_out_rgb_t ocsc0_rgb_aligned;
  afl_out_rgb_t oetf_rgb_aligned;

  always_comb begin
    for (int k = 0; k < PPC; k++) begin
      for (int c = 0; c < 3; c++) begin
        ocsc0_rgb[k][c] = ocsc0_item.pixel[k].color[c];
        oetf_rgb[k][c]  = oetf_item.pixel[k].color[c];
        ocsc1_rgb[k][c] = ocsc1_item.pixel[k].color[c];
      end
    end
  end

  afl_delay #(
      .WIDTH($bits(afl_out_rgb_t)),
      .DEPTH(OETF_LATENCY + OCSC1_LATENCY)
  ) u_ocsc0_align (
      .clk     (clk),
      .enable  (en),
      .in_data (ocsc0_rgb),
      .out_data(ocsc0_rgb_aligned)
  );

  afl_delay #(
      .WIDTH($bits(afl_out_rgb_t)),
      .DEPTH(OCSC1_LATENCY)
  ) u_oetf_align (
      .clk     (clk),
      .enable  (en),
      .in_data (oetf_rgb),
      .out_data(oetf_rgb_aligned)
  );

  // Output hub; the blender's drain has already applied the alpha fill
  function automatic afl_out_rgb_t hub_select(input afl_outhub_e source, input afl_out_rgb_t ocsc0,
                                              input afl_out_rgb_t oetf, input afl_out_rgb_t ocsc1);
    case (source)
      OUTHUB_OETF: return oetf;
      OUTHUB_OCSC1: return ocsc1;
      default: return ocsc0;
    endcase
  endfunction

  afl_out_rgb_t out_rgb;
  afl_out_rgb_t tap_rgb;
  afl_drain_t   hub_item;
  afl_drain_t   hub_q;
  afl_out_rgb_t tap_rgb_q;

  assign out_rgb = hub_select(out_cfg.hub.outg_src, ocsc0_rgb_aligned, oetf_rgb_aligned, ocsc1_rgb);
  assign tap_rgb = hub_select(out_cfg.hub.tnr_src, ocsc0_rgb_aligned, oetf_rgb_aligned, ocsc1_rgb);

  // Codes reach the formatter from the OETF on; OCSC0 gives FP16, which
  // OutGInputU16 takes as a code for the fixed-point formats
  logic hub_fixed;
  afl_out_rgb_t clamped_rgb;

  assign hub_fixed = (out_cfg.ctrl.oetf_en && out_cfg.hub.outg_src != OUTHUB_OCSC0) ||
      (out_cfg.ctrl.input_u16 && !wide);

  afl_out_clamp u_clamp (
      .clk      (clk),
      .en       (en),
      .enable   (out_cfg.ctrl.clamp_en),
      .fp16_out (wide),
      .fixed    (hub_fixed),
      .limits   (out_cfg.clamp),
      .in_value (out_rgb),
      .out_value(clamped_rgb)
  );

  always_comb begin
    hub_item = ocsc1_item;
    for (int k = 0; k < PPC; k++) begin
      for (int c = 0; c < 3; c++) begin
        hub_item.pixel[k].color[c] = clamped_rgb[k][c];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      hub_q <= hub_item;
      tap_rgb_q <= tap_rgb;
    end
  end

  // TNR tap. Until the OETF is built the tapped components are the FP16
  // values of the selected stage.

  afl_skid #(
      .WIDTH($bits(afl_tnr_tap_t))
  ) u_tap_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tap_push && en),
      .in_ready (tap_ready_in),
      .in_data  ({tap_rgb_q, hub_q.pos}),
      .out_valid(tap_valid),
      .out_ready(tap_ready),
      .out_data (tap_data)
  );

  // Stochastic rounding noise, taken from the OETF's position so that it
  // meets the quantizer's rounding stage
  localparam int unsigned DitherDelay = OCSC1_LATENCY + HUB_LATENCY + QUANT_LATENCY - 1 - DITHER_LATENCY;

  logic [DITHER_COORD_W-1:0] dither_x;
  logic [DITHER_COORD_W-1:0] dither_y;
  logic dither_column;
  logic [2*DITHER_COORD_W:0] dither_position;
  logic [PPC-1:0][3:0][15:0] noise;

  assign dither_position = {
    oetf_item.pos.x[DITHER_COORD_W-1:0], oetf_item.pos.y[DITHER_COORD_W-1:0], oetf_item.pos.column
  };

  afl_delay #(
      .WIDTH(2 * DITHER_COORD_W + 1),
      .DEPTH(DitherDelay)
  ) u_dither_align (
      .clk     (clk),
      .enable  (en),
      .in_data (dither_position),
      .out_data({dither_x, dither_y, dither_column})
  );

  afl_out_dither u_dither (
      .clk      (clk),
      .en       (en),
      .transpose(out_cfg.ctrl.transpose),
      .flip_x   (out_cfg.ctrl.flip_x),
      .flip_y   (out_cfg.ctrl.flip_y),
      .last_x   (memory_last_x_q[DITHER_COORD_W-1:0]),
      .last_y   (memory_last_y_q[DITHER_COORD_W-1:0]),
      .seed     (out_cfg.random_seed),
      .x        (dither_x),
      .y        (dither_y),
      .column   (dither_column),
      .noise    (noise)
  );

  // Quantize
  afl_out_depth_e color_depth;
  afl_out_depth_e alpha_depth;
  afl_fp16_warn_t [PPC-1:0][3:0] warn;
  logic [PPC-1:0][3:0][CODE_W-1:0] code;
  logic [PPC-1:0][3:0][FP16_W-1:0] fp16;

  assign color_depth = fmt_q.depth;
  assign alpha_depth = out_cfg.fmt.pixel_format == FMT_A2R10G10B10 ? DEPTH_2 : DEPTH_8;

  // Each quantizer takes its own copy of the depth and of the code flag,
  // because one register would drive the shifters of all of them. keep
  // holds the copies apart through synthesis.
  for (genvar k = 0; k < PPC; k++) begin : g_lane
    for (genvar c = 0; c < 4; c++) begin : g_comp
      (* keep *) afl_out_depth_e depth_q;
      logic fixed_q;

      always_ff @(posedge clk) begin
        depth_q <= c == ALPHA ? alpha_depth : color_depth;
      end

      if (c == ALPHA) begin : g_alpha
        assign fixed_q = 1'b0;
      end else begin : g_color
        (* keep *) logic copy_q;

        always_ff @(posedge clk) begin
          if (en) begin
            copy_q <= hub_fixed;
          end
        end

        assign fixed_q = copy_q;
      end

      afl_out_quantize u_quantize (
          .clk       (clk),
          .en        (en),
          .value     (hub_q.pixel[k].color[c]),
          .fixed     (fixed_q),
          .depth     (depth_q),
          .round_mode(out_cfg.ctrl.round_mode),
          .fp16_mode (out_cfg.ctrl.fp16_mode),
          .noise     (noise[k][c]),
          .warn      (warn[k][c]),
          .code      (code[k][c]),
          .fp16_out  (fp16[k][c])
      );
    end
  end

  // Lanes and memory position beside the quantizer
  logic [PPC-1:0] lanes_q1;
  logic [PPC-1:0] lanes_q2;
  logic [PPC-1:0] lanes_q3;
  logic [QUANT_LATENCY-1:0] tile_end_q;
  // Only the parities and the quad's place in the row are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  afl_coord_t along;
  afl_coord_t across;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ROW_QUAD_W+1:0] place;
  logic [ROW_QUAD_W+1:0] place_q;

  assign along  = out_cfg.ctrl.transpose ? hub_q.pos.y : hub_q.pos.x;
  assign across = out_cfg.ctrl.transpose ? hub_q.pos.x : hub_q.pos.y;
  assign place  = {along[0], across[0], along[PPC_W+:ROW_QUAD_W]};

  always_ff @(posedge clk) begin
    if (en) begin
      lanes_q1   <= hub_q.pos.lanes;
      lanes_q2   <= lanes_q1;
      lanes_q3   <= lanes_q2;
      tile_end_q <= {tile_end_q[QUANT_LATENCY-2:0], hub_q.pos.tile_end};
    end
  end

  afl_delay #(
      .WIDTH($bits(place)),
      .DEPTH(QUANT_LATENCY)
  ) u_place_align (
      .clk     (clk),
      .enable  (en),
      .in_data (place),
      .out_data(place_q)
  );

  // Output warnings of written components, FP16 output only
  afl_fp16_warn_t warn_seen;
  afl_fp16_warn_t warn_q;

  always_comb begin
    warn_seen = '0;
    for (int k = 0; k < PPC; k++) begin
      for (int c = 0; c < 4; c++) begin
        if (wide && lanes_q1[k] && !(c == ALPHA && keep_alpha)) begin
          warn_seen = warn_seen | warn[k][c];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      warn_q <= '0;
    end else begin
      warn_q <= valid_q[QuantStage] && en ? warn_seen : '0;
    end
  end

  assign status.warn_output = warn_q;
  assign status.warn_ocsc0  = ocsc0_warn;

  // Chroma downsampling
  logic [PPC-1:0][3:0][CODE_W-1:0] chroma_code;
  logic [PPC-1:0][3:0][FP16_W-1:0] chroma_fp16;
  logic [PPC-1:0] chroma_lanes;
  logic chroma_tile_end;
  afl_out_chroma_t [PPC-1:0] chroma;
  logic [PPC-1:0] chroma_valid;

  afl_out_chroma u_chroma (
      .clk          (clk),
      .rst_n        (rst_n),
      .en           (en),
      .sub_x        (fmt_q.sub_x),
      .sub_y        (fmt_q.sub_y),
      .siting_x     (out_cfg.fmt.chroma_loc_h),
      .siting_y     (out_cfg.fmt.chroma_loc_v),
      .flip_x       (out_cfg.ctrl.flip_x),
      .flip_y       (out_cfg.ctrl.flip_y),
      .pair_x_phase (pair_x_phase_q),
      .pair_y_phase (pair_y_phase_q),
      .in_valid     (valid_q[ChromaStage]),
      .in_code      (code),
      .in_fp16      (fp16),
      .in_lanes     (lanes_q3),
      .in_tile_end  (tile_end_q[QUANT_LATENCY-1]),
      .in_along_odd (place_q[ROW_QUAD_W+1]),
      .in_across_odd(place_q[ROW_QUAD_W]),
      .in_row_quad  (place_q[ROW_QUAD_W-1:0]),
      .out_code     (chroma_code),
      .out_fp16     (chroma_fp16),
      .out_lanes    (chroma_lanes),
      .out_tile_end (chroma_tile_end),
      .chroma       (chroma),
      .chroma_valid (chroma_valid)
  );

  // Addresses, started as the quad leaves the chroma stages
  afl_coord_t addr_x;
  afl_coord_t addr_y;
  logic addr_column;
  logic [PPC-1:0][ADDR_W-1:0] lane_addr;
  logic [PLANES-1:1][ADDR_W-1:0] chroma_addr;
  logic [PLANES-1:0][WORD_ADDR_W-1:0] next_word;
  logic [PLANES-1:0][ADDR_W-1:0] plane_base;
  logic run;
  logic reverse;

  afl_delay #(
      .WIDTH(2 * COORD_W + 1),
      .DEPTH(CHROMA_LATENCY)
  ) u_addr_align (
      .clk     (clk),
      .enable  (en),
      .in_data ({hub_q.pos.x, hub_q.pos.y, hub_q.pos.column}),
      .out_data({addr_x, addr_y, addr_column})
  );

  always_comb begin
    for (int p = 0; p < PLANES; p++) begin
      plane_base[p] = out_cfg.plane_addr[p][ADDR_W-1:0];
    end
  end

  afl_out_addr u_addr (
      .clk              (clk),
      .en               (en),
      .transpose        (out_cfg.ctrl.transpose),
      .flip_x           (out_cfg.ctrl.flip_x),
      .flip_y           (out_cfg.ctrl.flip_y),
      .last_x           (memory_last_x_q),
      .last_y           (memory_last_y_q),
      .sub_x            (fmt_q.sub_x),
      .sub_y            (fmt_q.sub_y),
      .luma_bytes_log2  (fmt_q.luma_bytes_log2),
      .chroma_bytes_log2(fmt_q.chroma_bytes_log2),
      .base             (plane_base),
      .pitch            (out_cfg.plane_pitch),
      .x                (addr_x),
      .y                (addr_y),
      .column           (addr_column),
      .addr             (lane_addr),
      .chroma_addr      (chroma_addr),
      .next_word        (next_word),
      .run              (run),
      .reverse          (reverse)
  );

  // Pack
  afl_out_item_t [PLANES-1:0] item;

  afl_out_pack u_pack (
      .clk         (clk),
      .en          (en),
      .format      (out_cfg.fmt.pixel_format),
      .fmt         (fmt_q),
      .keep_alpha  (keep_alpha),
      .wr_disable  (out_cfg.ctrl.wr_disable),
      .code        (chroma_code),
      .fp16        (chroma_fp16),
      .lanes       (chroma_lanes),
      .tile_end    (chroma_tile_end),
      .chroma      (chroma),
      .chroma_valid(chroma_valid),
      .addr        (lane_addr),
      .chroma_addr (chroma_addr),
      .next_word   (next_word),
      .run         (run),
      .reverse     (reverse),
      .item        (item)
  );

  // Segments. The emitter sees no item while the TNR tap holds the stages,
  // because it would take the item again in the next cycle.
  afl_out_emit u_emit (
      .clk         (clk),
      .rst_n       (rst_n),
      .item_valid  (valid_q[LastStage] && (!tap_push || tap_ready_in)),
      .item        (item),
      .item_take   (item_take),
      .seg_valid   (seg_valid),
      .seg_ready   (seg_ready),
      .seg         (seg_data),
      .tile_drained(tile_drained)
  );

endmodule
