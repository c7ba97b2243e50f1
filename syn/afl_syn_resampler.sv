// Resampler with flat ports, synthesized alone
module afl_syn_resampler
  import afl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input afl_desc_t cfg_cfg,
    input logic cfg_job_start,
    input logic cfg_job_active,
    input logic cfg_stop,
    input logic [DESC_SLOTS-1:0][PLANES-1:0][SURF_ID_W-1:0] cfg_surface_id,
    input logic comp_in_valid,
    output logic comp_in_ready,
    input afl_fp_comp_t comp_in_data,
    input logic strip_in_valid,
    output logic strip_in_ready,
    input afl_src_pkg::afl_strip_item_t strip_in_data,
    output logic quad_out_valid,
    input logic quad_out_ready,
    output afl_src_quad_t quad_out_data,
    input logic tbl_valid,
    input afl_table_e tbl_table_id,
    input logic [SLOT_W-1:0] tbl_slot,
    input logic tbl_header,
    input logic [TABLE_INDEX_W-1:0] tbl_index,
    input logic [TABLE_DATA_W-1:0] tbl_data,
    output afl_fp16_warn_t strip_warn
);

  afl_cfg_if cfg (.clk(clk));
  afl_stream_if #(.T(afl_fp_comp_t)) comp_in (.clk(clk));
  afl_stream_if #(.T(afl_src_pkg::afl_strip_item_t)) strip_in (.clk(clk));
  afl_stream_if #(.T(afl_src_quad_t)) quad_out (.clk(clk));
  afl_tbl_wr_if tbl (.clk(clk));

  assign cfg.cfg = cfg_cfg;
  assign cfg.job_start = cfg_job_start;
  assign cfg.job_active = cfg_job_active;
  assign cfg.stop = cfg_stop;
  assign cfg.surface_id = cfg_surface_id;
  assign comp_in.valid = comp_in_valid;
  assign comp_in_ready = comp_in.ready;
  assign comp_in.data = comp_in_data;
  assign strip_in.valid = strip_in_valid;
  assign strip_in_ready = strip_in.ready;
  assign strip_in.data = strip_in_data;
  assign quad_out_valid = quad_out.valid;
  assign quad_out.ready = quad_out_ready;
  assign quad_out_data = quad_out.data;
  assign tbl.valid = tbl_valid;
  assign tbl.table_id = tbl_table_id;
  assign tbl.slot = tbl_slot;
  assign tbl.header = tbl_header;
  assign tbl.index = tbl_index;
  assign tbl.data = tbl_data;

  afl_resampler u_unit (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .comp_in(comp_in),
      .strip_in(strip_in),
      .quad_out(quad_out),
      .tbl(tbl),
      .strip_warn(strip_warn)
  );

endmodule
