// Blender with flat ports, synthesized alone
module afl_syn_blender
  import afl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input afl_desc_t cfg_cfg,
    input logic cfg_job_start,
    input logic cfg_job_active,
    input logic cfg_stop,
    input logic [DESC_SLOTS-1:0][PLANES-1:0][SURF_ID_W-1:0] cfg_surface_id,
    input logic quad_in_valid,
    output logic quad_in_ready,
    input afl_quad_pix_t quad_in_data,
    output logic drain_out_valid,
    input logic drain_out_ready,
    output afl_drain_t drain_out_data,
    output logic status_pass_retired,
    output afl_fp16_warn_t status_warn_blender
);

  afl_cfg_if cfg (.clk(clk));
  afl_stream_if #(.T(afl_quad_pix_t)) quad_in (.clk(clk));
  afl_stream_if #(.T(afl_drain_t)) drain_out (.clk(clk));
  afl_status_if status (.clk(clk));

  assign cfg.cfg = cfg_cfg;
  assign cfg.job_start = cfg_job_start;
  assign cfg.job_active = cfg_job_active;
  assign cfg.stop = cfg_stop;
  assign cfg.surface_id = cfg_surface_id;
  assign quad_in.valid = quad_in_valid;
  assign quad_in_ready = quad_in.ready;
  assign quad_in.data = quad_in_data;
  assign drain_out_valid = drain_out.valid;
  assign drain_out.ready = drain_out_ready;
  assign drain_out_data = drain_out.data;
  assign status_pass_retired = status.pass_retired;
  assign status_warn_blender = status.warn_blender;

  afl_blender u_unit (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .quad_in(quad_in),
      .drain_out(drain_out),
      .status(status)
  );

endmodule
