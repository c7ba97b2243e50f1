// Read DMA with flat ports, synthesized alone
module afl_syn_rd_dma
  import afl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input afl_desc_t cfg_cfg,
    input logic cfg_job_start,
    input logic cfg_job_active,
    input logic cfg_stop,
    input logic [DESC_SLOTS-1:0][PLANES-1:0][SURF_ID_W-1:0] cfg_surface_id,
    output logic status_rd_pixel_idle,
    output logic status_rd_err,
    output logic arvalid,
    input logic arready,
    output logic [ARID_W-1:0] arid,
    output logic [ADDR_W-1:0] araddr,
    output logic [7:0] arlen,
    output logic [2:0] arsize,
    output logic [1:0] arburst,
    output logic [3:0] arcache,
    output logic [2:0] arprot,
    input logic rvalid,
    output logic rready,
    input logic [ARID_W-1:0] rid,
    input logic [AXI_DW-1:0] rdata,
    input logic [1:0] rresp,
    input logic rlast,
    input logic fill_req_valid,
    output logic fill_req_ready,
    input afl_fill_req_t fill_req,
    output logic fill_data_valid,
    output afl_fill_data_t fill_data,
    input logic fe_rd_req_valid,
    output logic fe_rd_req_ready,
    input logic [ADDR_W-1:0] fe_rd_req_addr,
    input logic [7:0] fe_rd_req_len,
    input logic [RD_TAG_W-1:0] fe_rd_req_tag,
    output logic fe_rd_resp_valid,
    output logic [AXI_DW-1:0] fe_rd_resp_data,
    output logic [RD_TAG_W-1:0] fe_rd_resp_tag,
    output logic fe_rd_resp_last,
    output logic fe_rd_resp_err,
    input logic mesh_rd_req_valid,
    output logic mesh_rd_req_ready,
    input logic [ADDR_W-1:0] mesh_rd_req_addr,
    input logic [7:0] mesh_rd_req_len,
    input logic [RD_TAG_W-1:0] mesh_rd_req_tag,
    output logic mesh_rd_resp_valid,
    output logic [AXI_DW-1:0] mesh_rd_resp_data,
    output logic [RD_TAG_W-1:0] mesh_rd_resp_tag,
    output logic mesh_rd_resp_last,
    output logic mesh_rd_resp_err,
    input logic tnr_prev_rd_req_valid,
    output logic tnr_prev_rd_req_ready,
    input logic [ADDR_W-1:0] tnr_prev_rd_req_addr,
    input logic [7:0] tnr_prev_rd_req_len,
    input logic [RD_TAG_W-1:0] tnr_prev_rd_req_tag,
    output logic tnr_prev_rd_resp_valid,
    output logic [AXI_DW-1:0] tnr_prev_rd_resp_data,
    output logic [RD_TAG_W-1:0] tnr_prev_rd_resp_tag,
    output logic tnr_prev_rd_resp_last,
    output logic tnr_prev_rd_resp_err,
    input logic tnr_alpha_rd_req_valid,
    output logic tnr_alpha_rd_req_ready,
    input logic [ADDR_W-1:0] tnr_alpha_rd_req_addr,
    input logic [7:0] tnr_alpha_rd_req_len,
    input logic [RD_TAG_W-1:0] tnr_alpha_rd_req_tag,
    output logic tnr_alpha_rd_resp_valid,
    output logic [AXI_DW-1:0] tnr_alpha_rd_resp_data,
    output logic [RD_TAG_W-1:0] tnr_alpha_rd_resp_tag,
    output logic tnr_alpha_rd_resp_last,
    output logic tnr_alpha_rd_resp_err,
    input logic tnr_apron_rd_req_valid,
    output logic tnr_apron_rd_req_ready,
    input logic [ADDR_W-1:0] tnr_apron_rd_req_addr,
    input logic [7:0] tnr_apron_rd_req_len,
    input logic [RD_TAG_W-1:0] tnr_apron_rd_req_tag,
    output logic tnr_apron_rd_resp_valid,
    output logic [AXI_DW-1:0] tnr_apron_rd_resp_data,
    output logic [RD_TAG_W-1:0] tnr_apron_rd_resp_tag,
    output logic tnr_apron_rd_resp_last,
    output logic tnr_apron_rd_resp_err
);

  afl_cfg_if cfg (.clk(clk));
  afl_status_if status (.clk(clk));
  afl_fill_if fill (.clk(clk));
  afl_rd_client_if fe_rd (.clk(clk));
  afl_rd_client_if mesh_rd (.clk(clk));
  afl_rd_client_if tnr_prev_rd (.clk(clk));
  afl_rd_client_if tnr_alpha_rd (.clk(clk));
  afl_rd_client_if tnr_apron_rd (.clk(clk));

  assign cfg.cfg = cfg_cfg;
  assign cfg.job_start = cfg_job_start;
  assign cfg.job_active = cfg_job_active;
  assign cfg.stop = cfg_stop;
  assign cfg.surface_id = cfg_surface_id;
  assign status_rd_pixel_idle = status.rd_pixel_idle;
  assign status_rd_err = status.rd_err;
  assign fill.req_valid = fill_req_valid;
  assign fill_req_ready = fill.req_ready;
  assign fill.req = fill_req;
  assign fill_data_valid = fill.data_valid;
  assign fill_data = fill.data;
  assign fe_rd.req_valid = fe_rd_req_valid;
  assign fe_rd_req_ready = fe_rd.req_ready;
  assign fe_rd.req_addr = fe_rd_req_addr;
  assign fe_rd.req_len = fe_rd_req_len;
  assign fe_rd.req_tag = fe_rd_req_tag;
  assign fe_rd_resp_valid = fe_rd.resp_valid;
  assign fe_rd_resp_data = fe_rd.resp_data;
  assign fe_rd_resp_tag = fe_rd.resp_tag;
  assign fe_rd_resp_last = fe_rd.resp_last;
  assign fe_rd_resp_err = fe_rd.resp_err;
  assign mesh_rd.req_valid = mesh_rd_req_valid;
  assign mesh_rd_req_ready = mesh_rd.req_ready;
  assign mesh_rd.req_addr = mesh_rd_req_addr;
  assign mesh_rd.req_len = mesh_rd_req_len;
  assign mesh_rd.req_tag = mesh_rd_req_tag;
  assign mesh_rd_resp_valid = mesh_rd.resp_valid;
  assign mesh_rd_resp_data = mesh_rd.resp_data;
  assign mesh_rd_resp_tag = mesh_rd.resp_tag;
  assign mesh_rd_resp_last = mesh_rd.resp_last;
  assign mesh_rd_resp_err = mesh_rd.resp_err;
  assign tnr_prev_rd.req_valid = tnr_prev_rd_req_valid;
  assign tnr_prev_rd_req_ready = tnr_prev_rd.req_ready;
  assign tnr_prev_rd.req_addr = tnr_prev_rd_req_addr;
  assign tnr_prev_rd.req_len = tnr_prev_rd_req_len;
  assign tnr_prev_rd.req_tag = tnr_prev_rd_req_tag;
  assign tnr_prev_rd_resp_valid = tnr_prev_rd.resp_valid;
  assign tnr_prev_rd_resp_data = tnr_prev_rd.resp_data;
  assign tnr_prev_rd_resp_tag = tnr_prev_rd.resp_tag;
  assign tnr_prev_rd_resp_last = tnr_prev_rd.resp_last;
  assign tnr_prev_rd_resp_err = tnr_prev_rd.resp_err;
  assign tnr_alpha_rd.req_valid = tnr_alpha_rd_req_valid;
  assign tnr_alpha_rd_req_ready = tnr_alpha_rd.req_ready;
  assign tnr_alpha_rd.req_addr = tnr_alpha_rd_req_addr;
  assign tnr_alpha_rd.req_len = tnr_alpha_rd_req_len;
  assign tnr_alpha_rd.req_tag = tnr_alpha_rd_req_tag;
  assign tnr_alpha_rd_resp_valid = tnr_alpha_rd.resp_valid;
  assign tnr_alpha_rd_resp_data = tnr_alpha_rd.resp_data;
  assign tnr_alpha_rd_resp_tag = tnr_alpha_rd.resp_tag;
  assign tnr_alpha_rd_resp_last = tnr_alpha_rd.resp_last;
  assign tnr_alpha_rd_resp_err = tnr_alpha_rd.resp_err;
  assign tnr_apron_rd.req_valid = tnr_apron_rd_req_valid;
  assign tnr_apron_rd_req_ready = tnr_apron_rd.req_ready;
  assign tnr_apron_rd.req_addr = tnr_apron_rd_req_addr;
  assign tnr_apron_rd.req_len = tnr_apron_rd_req_len;
  assign tnr_apron_rd.req_tag = tnr_apron_rd_req_tag;
  assign tnr_apron_rd_resp_valid = tnr_apron_rd.resp_valid;
  assign tnr_apron_rd_resp_data = tnr_apron_rd.resp_data;
  assign tnr_apron_rd_resp_tag = tnr_apron_rd.resp_tag;
  assign tnr_apron_rd_resp_last = tnr_apron_rd.resp_last;
  assign tnr_apron_rd_resp_err = tnr_apron_rd.resp_err;

  afl_rd_dma u_unit (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .status(status),
      .arvalid(arvalid),
      .arready(arready),
      .arid(arid),
      .araddr(araddr),
      .arlen(arlen),
      .arsize(arsize),
      .arburst(arburst),
      .arcache(arcache),
      .arprot(arprot),
      .rvalid(rvalid),
      .rready(rready),
      .rid(rid),
      .rdata(rdata),
      .rresp(rresp),
      .rlast(rlast),
      .fill(fill),
      .fe_rd(fe_rd),
      .mesh_rd(mesh_rd),
      .tnr_prev_rd(tnr_prev_rd),
      .tnr_alpha_rd(tnr_alpha_rd),
      .tnr_apron_rd(tnr_apron_rd)
  );

endmodule
