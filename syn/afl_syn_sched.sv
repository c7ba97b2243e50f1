// Tile scheduler with flat ports, synthesized alone
module afl_syn_sched
  import afl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input afl_desc_t cfg_cfg,
    input logic cfg_job_start,
    input logic cfg_job_active,
    input logic cfg_stop,
    input logic [DESC_SLOTS-1:0][PLANES-1:0][SURF_ID_W-1:0] cfg_surface_id,
    output logic status_sched_done,
    output logic [31:0] status_tiles_issued,
    input logic status_pass_retired,
    output logic pass_out_valid,
    input logic pass_out_ready,
    output afl_pass_t pass_out_data
);

  afl_cfg_if cfg (.clk(clk));
  afl_status_if status (.clk(clk));
  afl_stream_if #(.T(afl_pass_t)) pass_out (.clk(clk));

  assign cfg.cfg = cfg_cfg;
  assign cfg.job_start = cfg_job_start;
  assign cfg.job_active = cfg_job_active;
  assign cfg.stop = cfg_stop;
  assign cfg.surface_id = cfg_surface_id;
  assign status_sched_done = status.sched_done;
  assign status_tiles_issued = status.tiles_issued;
  assign status.pass_retired = status_pass_retired;
  assign pass_out_valid = pass_out.valid;
  assign pass_out.ready = pass_out_ready;
  assign pass_out_data = pass_out.data;

  afl_tile_sched u_unit (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .status(status),
      .pass_out(pass_out)
  );

endmodule
