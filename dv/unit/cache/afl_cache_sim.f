rtl/pkg/afl_pkg.sv
rtl/if/afl_cfg_if.sv
rtl/if/afl_stream_if.sv
rtl/if/afl_fill_if.sv
-f dv/unit/common/afl_common_sim.f
rtl/cache/afl_cache_pkg.sv
rtl/cache/afl_cache_addr.sv
rtl/cache/afl_cache_ways.sv
rtl/cache/afl_cache_tags.sv
rtl/cache/afl_cache_fill_req.sv
rtl/cache/afl_cache_latency_fifo.sv
rtl/cache/afl_cache_fill_buf.sv
rtl/cache/afl_cache_data.sv
rtl/cache/afl_src_cache.sv
rtl/cache/afl_src_cache_chk.sv
rtl/cache/afl_cache_bind.sv
