// Surface cache with flat ports, synthesized alone
module afl_syn_cache
  import afl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input afl_desc_t cfg_cfg,
    input logic cfg_job_start,
    input logic cfg_job_active,
    input logic cfg_stop,
    input logic [DESC_SLOTS-1:0][PLANES-1:0][SURF_ID_W-1:0] cfg_surface_id,
    input logic fp_req_in_valid,
    output logic fp_req_in_ready,
    input afl_fp_req_t fp_req_in_data,
    output logic fp_data_out_valid,
    input logic fp_data_out_ready,
    output afl_fp_data_t fp_data_out_data,
    output logic fill_req_valid,
    input logic fill_req_ready,
    output afl_fill_req_t fill_req,
    input logic fill_data_valid,
    input afl_fill_data_t fill_data
);

  afl_cfg_if cfg (.clk(clk));
  afl_stream_if #(.T(afl_fp_req_t)) fp_req_in (.clk(clk));
  afl_stream_if #(.T(afl_fp_data_t)) fp_data_out (.clk(clk));
  afl_fill_if fill (.clk(clk));

  assign cfg.cfg = cfg_cfg;
  assign cfg.job_start = cfg_job_start;
  assign cfg.job_active = cfg_job_active;
  assign cfg.stop = cfg_stop;
  assign cfg.surface_id = cfg_surface_id;
  assign fp_req_in.valid = fp_req_in_valid;
  assign fp_req_in_ready = fp_req_in.ready;
  assign fp_req_in.data = fp_req_in_data;
  assign fp_data_out_valid = fp_data_out.valid;
  assign fp_data_out.ready = fp_data_out_ready;
  assign fp_data_out_data = fp_data_out.data;
  assign fill_req_valid = fill.req_valid;
  assign fill.req_ready = fill_req_ready;
  assign fill_req = fill.req;
  assign fill.data_valid = fill_data_valid;
  assign fill.data = fill_data;

  afl_src_cache u_unit (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .fp_req_in(fp_req_in),
      .fp_data_out(fp_data_out),
      .fill(fill)
  );

endmodule
