-f dv/unit/resampler/afl_resampler_sim.f
dv/unit/resampler/tb_afl_resampler.sv
