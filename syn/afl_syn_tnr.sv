// Temporal noise reduction with flat ports, synthesized alone
module afl_syn_tnr
  import afl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input afl_desc_t cfg_cfg,
    input logic cfg_job_start,
    input logic cfg_job_active,
    input logic cfg_stop,
    input logic [DESC_SLOTS-1:0][PLANES-1:0][SURF_ID_W-1:0] cfg_surface_id,
    input logic tap_in_valid,
    output logic tap_in_ready,
    input afl_tnr_tap_t tap_in_data,
    output logic prev_rd_req_valid,
    input logic prev_rd_req_ready,
    output logic [ADDR_W-1:0] prev_rd_req_addr,
    output logic [7:0] prev_rd_req_len,
    output logic [RD_TAG_W-1:0] prev_rd_req_tag,
    input logic prev_rd_resp_valid,
    input logic [AXI_DW-1:0] prev_rd_resp_data,
    input logic [RD_TAG_W-1:0] prev_rd_resp_tag,
    input logic prev_rd_resp_last,
    input logic prev_rd_resp_err,
    output logic alpha_rd_req_valid,
    input logic alpha_rd_req_ready,
    output logic [ADDR_W-1:0] alpha_rd_req_addr,
    output logic [7:0] alpha_rd_req_len,
    output logic [RD_TAG_W-1:0] alpha_rd_req_tag,
    input logic alpha_rd_resp_valid,
    input logic [AXI_DW-1:0] alpha_rd_resp_data,
    input logic [RD_TAG_W-1:0] alpha_rd_resp_tag,
    input logic alpha_rd_resp_last,
    input logic alpha_rd_resp_err,
    output logic apron_rd_req_valid,
    input logic apron_rd_req_ready,
    output logic [ADDR_W-1:0] apron_rd_req_addr,
    output logic [7:0] apron_rd_req_len,
    output logic [RD_TAG_W-1:0] apron_rd_req_tag,
    input logic apron_rd_resp_valid,
    input logic [AXI_DW-1:0] apron_rd_resp_data,
    input logic [RD_TAG_W-1:0] apron_rd_resp_tag,
    input logic apron_rd_resp_last,
    input logic apron_rd_resp_err,
    output logic tnr_wr_seg_valid,
    input logic tnr_wr_seg_ready,
    output afl_wr_seg_t tnr_wr_seg,
    input logic tnr_wr_fence_done,
    output logic alpha_wr_seg_valid,
    input logic alpha_wr_seg_ready,
    output afl_wr_seg_t alpha_wr_seg,
    input logic alpha_wr_fence_done,
    output logic status_tnr_idle
);

  afl_cfg_if cfg (.clk(clk));
  afl_stream_if #(.T(afl_tnr_tap_t)) tap_in (.clk(clk));
  afl_rd_client_if prev_rd (.clk(clk));
  afl_rd_client_if alpha_rd (.clk(clk));
  afl_rd_client_if apron_rd (.clk(clk));
  afl_wr_client_if tnr_wr (.clk(clk));
  afl_wr_client_if alpha_wr (.clk(clk));
  afl_status_if status (.clk(clk));

  assign cfg.cfg = cfg_cfg;
  assign cfg.job_start = cfg_job_start;
  assign cfg.job_active = cfg_job_active;
  assign cfg.stop = cfg_stop;
  assign cfg.surface_id = cfg_surface_id;
  assign tap_in.valid = tap_in_valid;
  assign tap_in_ready = tap_in.ready;
  assign tap_in.data = tap_in_data;
  assign prev_rd_req_valid = prev_rd.req_valid;
  assign prev_rd.req_ready = prev_rd_req_ready;
  assign prev_rd_req_addr = prev_rd.req_addr;
  assign prev_rd_req_len = prev_rd.req_len;
  assign prev_rd_req_tag = prev_rd.req_tag;
  assign prev_rd.resp_valid = prev_rd_resp_valid;
  assign prev_rd.resp_data = prev_rd_resp_data;
  assign prev_rd.resp_tag = prev_rd_resp_tag;
  assign prev_rd.resp_last = prev_rd_resp_last;
  assign prev_rd.resp_err = prev_rd_resp_err;
  assign alpha_rd_req_valid = alpha_rd.req_valid;
  assign alpha_rd.req_ready = alpha_rd_req_ready;
  assign alpha_rd_req_addr = alpha_rd.req_addr;
  assign alpha_rd_req_len = alpha_rd.req_len;
  assign alpha_rd_req_tag = alpha_rd.req_tag;
  assign alpha_rd.resp_valid = alpha_rd_resp_valid;
  assign alpha_rd.resp_data = alpha_rd_resp_data;
  assign alpha_rd.resp_tag = alpha_rd_resp_tag;
  assign alpha_rd.resp_last = alpha_rd_resp_last;
  assign alpha_rd.resp_err = alpha_rd_resp_err;
  assign apron_rd_req_valid = apron_rd.req_valid;
  assign apron_rd.req_ready = apron_rd_req_ready;
  assign apron_rd_req_addr = apron_rd.req_addr;
  assign apron_rd_req_len = apron_rd.req_len;
  assign apron_rd_req_tag = apron_rd.req_tag;
  assign apron_rd.resp_valid = apron_rd_resp_valid;
  assign apron_rd.resp_data = apron_rd_resp_data;
  assign apron_rd.resp_tag = apron_rd_resp_tag;
  assign apron_rd.resp_last = apron_rd_resp_last;
  assign apron_rd.resp_err = apron_rd_resp_err;
  assign tnr_wr_seg_valid = tnr_wr.seg_valid;
  assign tnr_wr.seg_ready = tnr_wr_seg_ready;
  assign tnr_wr_seg = tnr_wr.seg;
  assign tnr_wr.fence_done = tnr_wr_fence_done;
  assign alpha_wr_seg_valid = alpha_wr.seg_valid;
  assign alpha_wr.seg_ready = alpha_wr_seg_ready;
  assign alpha_wr_seg = alpha_wr.seg;
  assign alpha_wr.fence_done = alpha_wr_fence_done;
  assign status_tnr_idle = status.tnr_idle;

  afl_tnr u_unit (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .tap_in(tap_in),
      .prev_rd(prev_rd),
      .alpha_rd(alpha_rd),
      .apron_rd(apron_rd),
      .tnr_wr(tnr_wr),
      .alpha_wr(alpha_wr),
      .status(status)
  );

endmodule
