// Write DMA with flat ports, synthesized alone
module afl_syn_wr_dma
  import afl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input afl_desc_t cfg_cfg,
    input logic cfg_job_start,
    input logic cfg_job_active,
    input logic cfg_stop,
    input logic [DESC_SLOTS-1:0][PLANES-1:0][SURF_ID_W-1:0] cfg_surface_id,
    output logic status_wr_idle,
    output logic status_wr_err,
    output logic awvalid,
    input logic awready,
    output logic [AWID_W-1:0] awid,
    output logic [ADDR_W-1:0] awaddr,
    output logic [7:0] awlen,
    output logic [2:0] awsize,
    output logic [1:0] awburst,
    output logic [3:0] awcache,
    output logic [2:0] awprot,
    output logic wvalid,
    input logic wready,
    output logic [AXI_DW-1:0] wdata,
    output logic [AXI_STRB_W-1:0] wstrb,
    output logic wlast,
    input logic bvalid,
    output logic bready,
    input logic [AWID_W-1:0] bid,
    input logic [1:0] bresp,
    input logic out_wr_seg_valid,
    output logic out_wr_seg_ready,
    input afl_wr_seg_t out_wr_seg,
    output logic out_wr_fence_done,
    input logic tnr_wr_seg_valid,
    output logic tnr_wr_seg_ready,
    input afl_wr_seg_t tnr_wr_seg,
    output logic tnr_wr_fence_done,
    input logic alpha_wr_seg_valid,
    output logic alpha_wr_seg_ready,
    input afl_wr_seg_t alpha_wr_seg,
    output logic alpha_wr_fence_done
);

  afl_cfg_if cfg (.clk(clk));
  afl_status_if status (.clk(clk));
  afl_wr_client_if out_wr (.clk(clk));
  afl_wr_client_if tnr_wr (.clk(clk));
  afl_wr_client_if alpha_wr (.clk(clk));

  assign cfg.cfg = cfg_cfg;
  assign cfg.job_start = cfg_job_start;
  assign cfg.job_active = cfg_job_active;
  assign cfg.stop = cfg_stop;
  assign cfg.surface_id = cfg_surface_id;
  assign status_wr_idle = status.wr_idle;
  assign status_wr_err = status.wr_err;
  assign out_wr.seg_valid = out_wr_seg_valid;
  assign out_wr_seg_ready = out_wr.seg_ready;
  assign out_wr.seg = out_wr_seg;
  assign out_wr_fence_done = out_wr.fence_done;
  assign tnr_wr.seg_valid = tnr_wr_seg_valid;
  assign tnr_wr_seg_ready = tnr_wr.seg_ready;
  assign tnr_wr.seg = tnr_wr_seg;
  assign tnr_wr_fence_done = tnr_wr.fence_done;
  assign alpha_wr.seg_valid = alpha_wr_seg_valid;
  assign alpha_wr_seg_ready = alpha_wr.seg_ready;
  assign alpha_wr.seg = alpha_wr_seg;
  assign alpha_wr_fence_done = alpha_wr.fence_done;

  afl_wr_dma u_unit (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .status(status),
      .awvalid(awvalid),
      .awready(awready),
      .awid(awid),
      .awaddr(awaddr),
      .awlen(awlen),
      .awsize(awsize),
      .awburst(awburst),
      .awcache(awcache),
      .awprot(awprot),
      .wvalid(wvalid),
      .wready(wready),
      .wdata(wdata),
      .wstrb(wstrb),
      .wlast(wlast),
      .bvalid(bvalid),
      .bready(bready),
      .bid(bid),
      .bresp(bresp),
      .out_wr(out_wr),
      .tnr_wr(tnr_wr),
      .alpha_wr(alpha_wr)
  );

endmodule
