+define+AFL_BUILD_SMALL
-f dv/unit/cache/afl_cache_sim.f
dv/unit/cache/tb_afl_src_cache.sv
