// Active job configuration, from the front end to every unit
interface afl_cfg_if (
    input logic clk
);
  import afl_pkg::*;

  afl_desc_t cfg;  // active bank, holds still from job_start to job end
  logic job_start;  // one cycle, first cycle with the new active bank
  logic job_active;  // from job_start until the job has completed
  logic stop;  // abort or error: finish the started tile, then stop
  logic [DESC_SLOTS-1:0][PLANES-1:0][SURF_ID_W-1:0] surface_id;

  modport frontend(input clk, output cfg, job_start, job_active, stop, surface_id);
  modport unit(input clk, cfg, job_start, job_active, stop, surface_id);
endinterface
