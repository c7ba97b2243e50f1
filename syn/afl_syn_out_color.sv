// Output color and formatter with flat ports, synthesized alone
module afl_syn_out_color
  import afl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input afl_desc_t cfg_cfg,
    input logic cfg_job_start,
    input logic cfg_job_active,
    input logic cfg_stop,
    input logic [DESC_SLOTS-1:0][PLANES-1:0][SURF_ID_W-1:0] cfg_surface_id,
    input logic drain_in_valid,
    output logic drain_in_ready,
    input afl_drain_t drain_in_data,
    output logic out_wr_seg_valid,
    input logic out_wr_seg_ready,
    output afl_wr_seg_t out_wr_seg,
    input logic out_wr_fence_done,
    output logic tnr_tap_valid,
    input logic tnr_tap_ready,
    output afl_tnr_tap_t tnr_tap_data,
    input logic tbl_valid,
    input afl_table_e tbl_table_id,
    input logic [SLOT_W-1:0] tbl_slot,
    input logic tbl_header,
    input logic [TABLE_INDEX_W-1:0] tbl_index,
    input logic [TABLE_DATA_W-1:0] tbl_data,
    output logic status_tile_drained,
    output afl_fp16_warn_t status_warn_ocsc0,
    output afl_fp16_warn_t status_warn_output
);

  afl_cfg_if cfg (.clk(clk));
  afl_stream_if #(.T(afl_drain_t)) drain_in (.clk(clk));
  afl_wr_client_if out_wr (.clk(clk));
  afl_stream_if #(.T(afl_tnr_tap_t)) tnr_tap (.clk(clk));
  afl_tbl_wr_if tbl (.clk(clk));
  afl_status_if status (.clk(clk));

  assign cfg.cfg = cfg_cfg;
  assign cfg.job_start = cfg_job_start;
  assign cfg.job_active = cfg_job_active;
  assign cfg.stop = cfg_stop;
  assign cfg.surface_id = cfg_surface_id;
  assign drain_in.valid = drain_in_valid;
  assign drain_in_ready = drain_in.ready;
  assign drain_in.data = drain_in_data;
  assign out_wr_seg_valid = out_wr.seg_valid;
  assign out_wr.seg_ready = out_wr_seg_ready;
  assign out_wr_seg = out_wr.seg;
  assign out_wr.fence_done = out_wr_fence_done;
  assign tnr_tap_valid = tnr_tap.valid;
  assign tnr_tap.ready = tnr_tap_ready;
  assign tnr_tap_data = tnr_tap.data;
  assign tbl.valid = tbl_valid;
  assign tbl.table_id = tbl_table_id;
  assign tbl.slot = tbl_slot;
  assign tbl.header = tbl_header;
  assign tbl.index = tbl_index;
  assign tbl.data = tbl_data;
  assign status_tile_drained = status.tile_drained;
  assign status_warn_ocsc0 = status.warn_ocsc0;
  assign status_warn_output = status.warn_output;

  afl_out_color u_unit (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .drain_in(drain_in),
      .out_wr(out_wr),
      .tnr_tap(tnr_tap),
      .tbl(tbl),
      .status(status)
  );

endmodule
