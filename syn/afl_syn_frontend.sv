// Job front end with flat ports, synthesized alone
module afl_syn_frontend
  import afl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [APB_AW-1:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_DW-1:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    output logic [APB_DW-1:0] prdata,
    output logic pready,
    output logic pslverr,
    output logic irq,
    output afl_desc_t cfg_cfg,
    output logic cfg_job_start,
    output logic cfg_job_active,
    output logic cfg_stop,
    output logic [DESC_SLOTS-1:0][PLANES-1:0][SURF_ID_W-1:0] cfg_surface_id,
    input logic status_sched_done,
    input logic [31:0] status_tiles_issued,
    input logic status_pass_retired,
    input logic status_tile_drained,
    input logic status_rd_pixel_idle,
    input logic status_rd_err,
    input logic status_wr_idle,
    input logic status_wr_err,
    input logic status_tnr_idle,
    input afl_fp16_warn_t status_warn_unpack,
    input afl_fp16_warn_t status_warn_fitp_csc0,
    input afl_fp16_warn_t status_warn_bitp_csc1,
    input afl_fp16_warn_t status_warn_blender,
    input afl_fp16_warn_t status_warn_ocsc0,
    input afl_fp16_warn_t status_warn_output,
    output logic rd_req_valid,
    input logic rd_req_ready,
    output logic [ADDR_W-1:0] rd_req_addr,
    output logic [7:0] rd_req_len,
    output logic [RD_TAG_W-1:0] rd_req_tag,
    input logic rd_resp_valid,
    input logic [AXI_DW-1:0] rd_resp_data,
    input logic [RD_TAG_W-1:0] rd_resp_tag,
    input logic rd_resp_last,
    input logic rd_resp_err,
    output logic tbl_valid,
    output afl_table_e tbl_table_id,
    output logic [SLOT_W-1:0] tbl_slot,
    output logic tbl_header,
    output logic [TABLE_INDEX_W-1:0] tbl_index,
    output logic [TABLE_DATA_W-1:0] tbl_data
);

  afl_cfg_if cfg (.clk(clk));
  afl_status_if status (.clk(clk));
  afl_rd_client_if rd (.clk(clk));
  afl_tbl_wr_if tbl (.clk(clk));

  assign cfg_cfg = cfg.cfg;
  assign cfg_job_start = cfg.job_start;
  assign cfg_job_active = cfg.job_active;
  assign cfg_stop = cfg.stop;
  assign cfg_surface_id = cfg.surface_id;
  assign status.sched_done = status_sched_done;
  assign status.tiles_issued = status_tiles_issued;
  assign status.pass_retired = status_pass_retired;
  assign status.tile_drained = status_tile_drained;
  assign status.rd_pixel_idle = status_rd_pixel_idle;
  assign status.rd_err = status_rd_err;
  assign status.wr_idle = status_wr_idle;
  assign status.wr_err = status_wr_err;
  assign status.tnr_idle = status_tnr_idle;
  assign status.warn_unpack = status_warn_unpack;
  assign status.warn_fitp_csc0 = status_warn_fitp_csc0;
  assign status.warn_bitp_csc1 = status_warn_bitp_csc1;
  assign status.warn_blender = status_warn_blender;
  assign status.warn_ocsc0 = status_warn_ocsc0;
  assign status.warn_output = status_warn_output;
  assign rd_req_valid = rd.req_valid;
  assign rd.req_ready = rd_req_ready;
  assign rd_req_addr = rd.req_addr;
  assign rd_req_len = rd.req_len;
  assign rd_req_tag = rd.req_tag;
  assign rd.resp_valid = rd_resp_valid;
  assign rd.resp_data = rd_resp_data;
  assign rd.resp_tag = rd_resp_tag;
  assign rd.resp_last = rd_resp_last;
  assign rd.resp_err = rd_resp_err;
  assign tbl_valid = tbl.valid;
  assign tbl_table_id = tbl.table_id;
  assign tbl_slot = tbl.slot;
  assign tbl_header = tbl.header;
  assign tbl_index = tbl.index;
  assign tbl_data = tbl.data;

  afl_job_frontend u_unit (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .cfg(cfg),
      .status(status),
      .rd(rd),
      .tbl(tbl)
  );

endmodule
