// Unpack and chroma upsampler with flat ports, synthesized alone
module afl_syn_unpack
  import afl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input afl_desc_t cfg_cfg,
    input logic cfg_job_start,
    input logic cfg_job_active,
    input logic cfg_stop,
    input logic [DESC_SLOTS-1:0][PLANES-1:0][SURF_ID_W-1:0] cfg_surface_id,
    input logic fp_in_valid,
    output logic fp_in_ready,
    input afl_fp_data_t fp_in_data,
    output logic comp_out_valid,
    input logic comp_out_ready,
    output afl_fp_comp_t comp_out_data,
    output afl_fp16_warn_t status_warn_unpack,
    input afl_fp16_warn_t strip_warn
);

  afl_cfg_if cfg (.clk(clk));
  afl_stream_if #(.T(afl_fp_data_t)) fp_in (.clk(clk));
  afl_stream_if #(.T(afl_fp_comp_t)) comp_out (.clk(clk));
  afl_status_if status (.clk(clk));

  assign cfg.cfg = cfg_cfg;
  assign cfg.job_start = cfg_job_start;
  assign cfg.job_active = cfg_job_active;
  assign cfg.stop = cfg_stop;
  assign cfg.surface_id = cfg_surface_id;
  assign fp_in.valid = fp_in_valid;
  assign fp_in_ready = fp_in.ready;
  assign fp_in.data = fp_in_data;
  assign comp_out_valid = comp_out.valid;
  assign comp_out.ready = comp_out_ready;
  assign comp_out_data = comp_out.data;
  assign status_warn_unpack = status.warn_unpack;

  afl_unpack_cups u_unit (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .fp_in(fp_in),
      .comp_out(comp_out),
      .status(status),
      .strip_warn(strip_warn)
  );

endmodule
