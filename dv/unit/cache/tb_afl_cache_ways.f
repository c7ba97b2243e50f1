rtl/pkg/afl_pkg.sv
rtl/if/afl_cfg_if.sv
rtl/cache/afl_cache_pkg.sv
rtl/cache/afl_cache_ways.sv
dv/unit/cache/tb_afl_cache_ways.sv
