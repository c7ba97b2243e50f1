rtl/pkg/afl_pkg.sv
-f dv/unit/common/afl_common_sim.f
rtl/if/afl_cfg_if.sv
rtl/if/afl_stream_if.sv
rtl/if/afl_status_if.sv
rtl/common/fp16/afl_fp16_pkg.sv
rtl/geom/afl_src_pkg.sv
rtl/unpack/afl_cups_pkg.sv
rtl/cache/afl_cache_pkg.sv
rtl/geom/afl_geom_planes.sv
rtl/geom/afl_geom_planes_chk.sv
rtl/geom/afl_geom_planes_bind.sv
rtl/unpack/afl_unpack_fmt.sv
rtl/unpack/afl_cups.sv
rtl/unpack/afl_cups_axes.sv
rtl/unpack/afl_cups_plan.sv
rtl/unpack/afl_cups_row.sv
rtl/unpack/afl_cups_window.sv
rtl/unpack/afl_unpack_cups.sv
rtl/unpack/afl_unpack_cups_chk.sv
rtl/unpack/afl_unpack_bind.sv
dv/unit/unpack/tb_afl_unpack_cups.sv
