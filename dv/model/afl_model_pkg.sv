// Job builder, reference model and scoreboard of the top-level testbench
`timescale 1ps / 1ps
package afl_model_pkg;

  import afl_tb_params_pkg::*;
  import afl_tb_pkg::*;
  import afl_regmap_pkg::*;

  `include "afl_fp16.svh"
  typedef class afl_image;
  typedef class afl_color_tables;
  typedef class afl_ref_color;
  typedef class afl_slot_yuv;
  typedef class afl_yuv_format;
  typedef class afl_ref_yuv;
  typedef class afl_ref_source;
  typedef class afl_job;
  typedef class afl_slot_cfg;
  typedef class afl_out_layout;
  `include "afl_color_cfg.svh"
  `include "afl_geom_cfg.svh"
  `include "afl_job.svh"
  `include "afl_ref_model.svh"
  `include "afl_ref_color.svh"
  `include "afl_ref_yuv.svh"
  `include "afl_ref_output.svh"
  `include "afl_ref_geom.svh"
  `include "afl_ref_filter.svh"
  `include "afl_ref_tnr.svh"
  `include "afl_scoreboard.svh"

endpackage
