rtl/pkg/afl_pkg.sv
rtl/common/color/afl_color_pkg.sv
rtl/out_color/afl_out_pkg.sv
rtl/tnr/afl_tnr_pkg.sv
rtl/if/afl_cfg_if.sv
rtl/if/afl_status_if.sv
rtl/if/afl_stream_if.sv
rtl/if/afl_rd_client_if.sv
rtl/if/afl_wr_client_if.sv
-f dv/unit/common/afl_common_sim.f
rtl/tnr/afl_tnr_rd_rows.sv
rtl/tnr/afl_tnr_fetch.sv
rtl/tnr/afl_tnr_intake.sv
rtl/tnr/afl_tnr_window.sv
rtl/tnr/afl_tnr_walk.sv
rtl/tnr/afl_tnr_sad.sv
rtl/tnr/afl_tnr_alpha.sv
rtl/tnr/afl_tnr_bilateral.sv
rtl/out_color/afl_out_dither.sv
rtl/tnr/afl_tnr_blend.sv
rtl/tnr/afl_tnr_core.sv
rtl/tnr/afl_tnr_pack.sv
rtl/tnr/afl_tnr_format.sv
rtl/tnr/afl_tnr_writer.sv
rtl/tnr/afl_tnr.sv
rtl/tnr/afl_tnr_chk.sv
rtl/tnr/afl_tnr_bind.sv
dv/unit/tnr/tb_afl_tnr.sv
