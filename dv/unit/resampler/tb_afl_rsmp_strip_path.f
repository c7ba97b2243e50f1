+incdir+dv/unit/resampler
-f dv/unit/resampler/afl_resampler_sim.f
rtl/resampler/afl_rsmp_taps.sv
rtl/resampler/afl_rsmp_horiz.sv
rtl/resampler/afl_rsmp_horiz_chk.sv
rtl/resampler/afl_rsmp_horiz_bind.sv
rtl/resampler/afl_rsmp_strip.sv
rtl/resampler/afl_rsmp_strip_chk.sv
rtl/resampler/afl_rsmp_strip_path_chk.sv
rtl/resampler/afl_rsmp_strip_bind.sv
rtl/resampler/afl_rsmp_strip_path_bind.sv
rtl/resampler/afl_rsmp_phase_coef.sv
rtl/resampler/afl_rsmp_strip_path.sv
dv/unit/resampler/tb_afl_rsmp_strip_path.sv
