// Job progress, errors and warnings reported to the front end
interface afl_status_if (
    input logic clk
);
  import afl_pkg::*;

  // tile scheduler
  logic                  sched_done;  // walk finished or stopped, until the next job_start
  logic           [31:0] tiles_issued;  // tiles started by the scheduler in this job
  // blender
  logic                  pass_retired;  // one pass left the blender, returns a pass credit
  // output color and formatter
  logic                  tile_drained;  // last segment of a tile accepted by the write DMA
  // read and write DMA
  logic                  rd_pixel_idle;  // no pixel, mesh or TNR read outstanding
  logic                  rd_err;  // error response on a pixel, mesh or TNR read
  logic                  wr_idle;  // nothing buffered and no write outstanding
  logic                  wr_err;  // error response on a write
  // TNR
  logic                  tnr_idle;
  // FP16 warnings, one pulse per event
  afl_fp16_warn_t        warn_unpack;
  afl_fp16_warn_t        warn_fitp_csc0;
  afl_fp16_warn_t        warn_bitp_csc1;
  afl_fp16_warn_t        warn_blender;
  afl_fp16_warn_t        warn_ocsc0;
  afl_fp16_warn_t        warn_output;

  modport frontend(
      input clk, sched_done, tiles_issued, pass_retired, tile_drained, rd_pixel_idle, rd_err, wr_idle,
      wr_err, tnr_idle, warn_unpack, warn_fitp_csc0, warn_bitp_csc1, warn_blender, warn_ocsc0,
      warn_output
  );
  modport sched(input clk, pass_retired, output sched_done, tiles_issued);
  modport blender(input clk, output pass_retired, warn_blender);
  modport out_color(input clk, output tile_drained, warn_ocsc0, warn_output);
  modport rd_dma(input clk, output rd_pixel_idle, rd_err);
  modport wr_dma(input clk, output wr_idle, wr_err);
  modport tnr(input clk, output tnr_idle);
  modport unpack(input clk, output warn_unpack);
  modport in_color(input clk, output warn_fitp_csc0, warn_bitp_csc1);
endinterface
