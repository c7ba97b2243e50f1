// Aflao-VPP compositor top level
//
// Flat APB, AXI and interrupt ports around the unit pipeline. The front end
// owns the registers and the active configuration; passes flow from the tile
// scheduler through geometry, cache, unpack, resampler, input color and the
// blender, and drained tiles go through the output color path (and TNR in the
// large build) to the write DMA.
module afl_vpp_top
  import afl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 subordinate
    input  logic [APB_AW-1:0] paddr,
    input  logic              psel,
    input  logic              penable,
    input  logic              pwrite,
    input  logic [APB_DW-1:0] pwdata,
    input  logic [       3:0] pstrb,
    input  logic [       2:0] pprot,
    output logic [APB_DW-1:0] prdata,
    output logic              pready,
    output logic              pslverr,

    // AXI4 read manager
    output logic              arvalid,
    input  logic              arready,
    output logic [ARID_W-1:0] arid,
    output logic [ADDR_W-1:0] araddr,
    output logic [       7:0] arlen,
    output logic [       2:0] arsize,
    output logic [       1:0] arburst,
    output logic [       3:0] arcache,
    output logic [       2:0] arprot,
    input  logic              rvalid,
    output logic              rready,
    input  logic [ARID_W-1:0] rid,
    input  logic [AXI_DW-1:0] rdata,
    input  logic [       1:0] rresp,
    input  logic              rlast,

    // AXI4 write manager
    output logic                  awvalid,
    input  logic                  awready,
    output logic [    AWID_W-1:0] awid,
    output logic [    ADDR_W-1:0] awaddr,
    output logic [           7:0] awlen,
    output logic [           2:0] awsize,
    output logic [           1:0] awburst,
    output logic [           3:0] awcache,
    output logic [           2:0] awprot,
    output logic                  wvalid,
    input  logic                  wready,
    output logic [    AXI_DW-1:0] wdata,
    output logic [AXI_STRB_W-1:0] wstrb,
    output logic                  wlast,
    input  logic                  bvalid,
    output logic                  bready,
    input  logic [    AWID_W-1:0] bid,
    input  logic [           1:0] bresp,

    output logic irq
);

  // Handshakes held low during reset. The unit outputs come from flops that
  // reset at the first clock edge of reset, so the ports are also gated with
  // rst_n to refuse a transfer in that first cycle too.
  logic unit_pready;
  logic unit_arvalid;
  logic unit_rready;
  logic unit_awvalid;
  logic unit_wvalid;
  logic unit_bready;

  assign pready  = unit_pready & rst_n;
  assign arvalid = unit_arvalid & rst_n;
  assign rready  = unit_rready & rst_n;
  assign awvalid = unit_awvalid & rst_n;
  assign wvalid  = unit_wvalid & rst_n;
  assign bready  = unit_bready & rst_n;

  // Unit connections
  afl_cfg_if cfg_bus (.clk(clk));
  afl_status_if status_bus (.clk(clk));
  afl_tbl_wr_if tbl_bus (.clk(clk));

  afl_rd_client_if fe_rd (.clk(clk));
  afl_rd_client_if mesh_rd (.clk(clk));
  afl_rd_client_if tnr_prev_rd (.clk(clk));
  afl_rd_client_if tnr_alpha_rd (.clk(clk));
  afl_rd_client_if tnr_apron_rd (.clk(clk));
  afl_fill_if fill_bus (.clk(clk));

  afl_wr_client_if out_wr (.clk(clk));
  afl_wr_client_if tnr_wr (.clk(clk));
  afl_wr_client_if alpha_wr (.clk(clk));

  afl_stream_if #(.T(afl_pass_t)) pass_stream (.clk(clk));
  afl_stream_if #(.T(afl_fp_req_t)) luma_req_stream (.clk(clk));
  afl_stream_if #(.T(afl_fp_req_t)) fp_req_stream (.clk(clk));
  afl_stream_if #(.T(afl_src_pkg::afl_strip_item_t)) strip_item_stream (.clk(clk));
  afl_stream_if #(.T(afl_fp_data_t)) fp_data_stream (.clk(clk));
  afl_stream_if #(.T(afl_fp_comp_t)) fp_comp_stream (.clk(clk));
  afl_stream_if #(.T(afl_src_quad_t)) scaled_stream (.clk(clk));
  afl_stream_if #(.T(afl_quad_pix_t)) color_stream (.clk(clk));
  afl_stream_if #(.T(afl_drain_t)) drain_stream (.clk(clk));
  afl_stream_if #(.T(afl_tnr_tap_t)) tnr_tap_stream (.clk(clk));

  // Job front end
  afl_job_frontend u_frontend (
      .clk    (clk),
      .rst_n  (rst_n),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (unit_pready),
      .pslverr(pslverr),
      .irq    (irq),
      .cfg    (cfg_bus),
      .status (status_bus),
      .rd     (fe_rd),
      .tbl    (tbl_bus)
  );

  // Tile scheduler
  afl_tile_sched u_sched (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg_bus),
      .status  (status_bus),
      .pass_out(pass_stream)
  );

  // Geometry engine
  afl_geom u_geom (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg_bus),
      .pass_in   (pass_stream),
      .fp_req_out(luma_req_stream),
      .strip_out (strip_item_stream),
      .mesh_rd   (mesh_rd)
  );

  // Chroma window requests of YUV slots
  afl_geom_planes u_planes (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg_bus),
      .req_in (luma_req_stream),
      .req_out(fp_req_stream)
  );

  // Surface cache
  afl_src_cache u_cache (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg_bus),
      .fp_req_in  (fp_req_stream),
      .fp_data_out(fp_data_stream),
      .fill       (fill_bus)
  );

  // Read DMA
  afl_rd_dma u_rd_dma (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg_bus),
      .status      (status_bus),
      .arvalid     (unit_arvalid),
      .arready     (arready),
      .arid        (arid),
      .araddr      (araddr),
      .arlen       (arlen),
      .arsize      (arsize),
      .arburst     (arburst),
      .arcache     (arcache),
      .arprot      (arprot),
      .rvalid      (rvalid),
      .rready      (unit_rready),
      .rid         (rid),
      .rdata       (rdata),
      .rresp       (rresp),
      .rlast       (rlast),
      .fill        (fill_bus),
      .fe_rd       (fe_rd),
      .mesh_rd     (mesh_rd),
      .tnr_prev_rd (tnr_prev_rd),
      .tnr_alpha_rd(tnr_alpha_rd),
      .tnr_apron_rd(tnr_apron_rd)
  );

  // Unpack and chroma upsampler
  afl_fp16_warn_t strip_warn;

  afl_unpack_cups u_unpack (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg_bus),
      .fp_in     (fp_data_stream),
      .comp_out  (fp_comp_stream),
      .status    (status_bus),
      .strip_warn(strip_warn)
  );

  // Resampler
  afl_resampler u_resampler (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg_bus),
      .comp_in   (fp_comp_stream),
      .strip_in  (strip_item_stream),
      .quad_out  (scaled_stream),
      .tbl       (tbl_bus),
      .strip_warn(strip_warn)
  );

  // Input color pipeline
  afl_in_color u_in_color (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg_bus),
      .quad_in (scaled_stream),
      .quad_out(color_stream),
      .tbl     (tbl_bus),
      .status  (status_bus)
  );

  // Blender
  afl_blender u_blender (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg_bus),
      .quad_in  (color_stream),
      .drain_out(drain_stream),
      .status   (status_bus)
  );

  // Output color and formatter
  afl_out_color u_out_color (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg_bus),
      .drain_in(drain_stream),
      .out_wr  (out_wr),
      .tnr_tap (tnr_tap_stream),
      .tbl     (tbl_bus),
      .status  (status_bus)
  );

  // Temporal noise reduction, large build only
  if (HAS_TNR) begin : g_tnr
    afl_tnr u_tnr (
        .clk     (clk),
        .rst_n   (rst_n),
        .cfg     (cfg_bus),
        .tap_in  (tnr_tap_stream),
        .prev_rd (tnr_prev_rd),
        .alpha_rd(tnr_alpha_rd),
        .apron_rd(tnr_apron_rd),
        .tnr_wr  (tnr_wr),
        .alpha_wr(alpha_wr),
        .status  (status_bus)
    );
  end else begin : g_no_tnr
    afl_tnr_tieoff u_tnr_tieoff (
        .tap_in  (tnr_tap_stream),
        .prev_rd (tnr_prev_rd),
        .alpha_rd(tnr_alpha_rd),
        .apron_rd(tnr_apron_rd),
        .tnr_wr  (tnr_wr),
        .alpha_wr(alpha_wr),
        .status  (status_bus)
    );
  end

  // Write DMA
  afl_wr_dma u_wr_dma (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg_bus),
      .status  (status_bus),
      .awvalid (unit_awvalid),
      .awready (awready),
      .awid    (awid),
      .awaddr  (awaddr),
      .awlen   (awlen),
      .awsize  (awsize),
      .awburst (awburst),
      .awcache (awcache),
      .awprot  (awprot),
      .wvalid  (unit_wvalid),
      .wready  (wready),
      .wdata   (wdata),
      .wstrb   (wstrb),
      .wlast   (wlast),
      .bvalid  (bvalid),
      .bready  (unit_bready),
      .bid     (bid),
      .bresp   (bresp),
      .out_wr  (out_wr),
      .tnr_wr  (tnr_wr),
      .alpha_wr(alpha_wr)
  );

endmodule
