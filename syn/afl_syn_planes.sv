// Chroma window requests of the geometry engine with flat ports, synthesized alone
module afl_syn_planes
  import afl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input afl_desc_t cfg_cfg,
    input logic cfg_job_start,
    input logic cfg_job_active,
    input logic cfg_stop,
    input logic [DESC_SLOTS-1:0][PLANES-1:0][SURF_ID_W-1:0] cfg_surface_id,
    input logic req_in_valid,
    output logic req_in_ready,
    input afl_fp_req_t req_in_data,
    output logic req_out_valid,
    input logic req_out_ready,
    output afl_fp_req_t req_out_data
);

  afl_cfg_if cfg (.clk(clk));
  afl_stream_if #(.T(afl_fp_req_t)) req_in (.clk(clk));
  afl_stream_if #(.T(afl_fp_req_t)) req_out (.clk(clk));

  assign cfg.cfg = cfg_cfg;
  assign cfg.job_start = cfg_job_start;
  assign cfg.job_active = cfg_job_active;
  assign cfg.stop = cfg_stop;
  assign cfg.surface_id = cfg_surface_id;
  assign req_in.valid = req_in_valid;
  assign req_in_ready = req_in.ready;
  assign req_in.data = req_in_data;
  assign req_out_valid = req_out.valid;
  assign req_out.ready = req_out_ready;
  assign req_out_data = req_out.data;

  afl_geom_planes u_unit (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .req_in(req_in),
      .req_out(req_out)
  );

endmodule
