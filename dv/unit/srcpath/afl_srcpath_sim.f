rtl/pkg/afl_pkg.sv
-f dv/unit/common/afl_common_sim.f
rtl/if/afl_cfg_if.sv
rtl/if/afl_stream_if.sv
rtl/if/afl_status_if.sv
rtl/if/afl_tbl_wr_if.sv
rtl/common/fp16/afl_fp16_pkg.sv
rtl/geom/afl_src_pkg.sv
rtl/resampler/afl_rsmp_coef_pkg.sv
rtl/resampler/afl_rsmp_pkg.sv
rtl/unpack/afl_cups_pkg.sv
rtl/unpack/afl_unpack_fmt.sv
rtl/unpack/afl_cups.sv
rtl/unpack/afl_cups_axes.sv
rtl/unpack/afl_cups_plan.sv
rtl/unpack/afl_cups_row.sv
rtl/unpack/afl_cups_window.sv
rtl/unpack/afl_unpack_cups.sv
rtl/unpack/afl_unpack_cups_chk.sv
rtl/unpack/afl_unpack_bind.sv
rtl/resampler/afl_rsmp_coef.sv
rtl/resampler/afl_rsmp_dot.sv
rtl/resampler/afl_rsmp_round.sv
rtl/resampler/afl_rsmp_block.sv
rtl/resampler/afl_rsmp_setup.sv
rtl/resampler/afl_rsmp_taps.sv
rtl/resampler/afl_rsmp_horiz.sv
rtl/resampler/afl_rsmp_strip.sv
rtl/resampler/afl_rsmp_phase_coef.sv
rtl/resampler/afl_rsmp_strip_path.sv
rtl/resampler/afl_rsmp_expand.sv
rtl/resampler/afl_resampler.sv
rtl/resampler/afl_resampler_chk.sv
rtl/resampler/afl_resampler_bind.sv
rtl/resampler/afl_rsmp_horiz_chk.sv
rtl/resampler/afl_rsmp_horiz_bind.sv
rtl/resampler/afl_rsmp_strip_chk.sv
rtl/resampler/afl_rsmp_strip_path_chk.sv
rtl/resampler/afl_rsmp_strip_bind.sv
rtl/resampler/afl_rsmp_strip_path_bind.sv
