rtl/pkg/afl_pkg.sv
rtl/cache/afl_cache_pkg.sv
dv/unit/cache/tb_afl_cache_map.sv
