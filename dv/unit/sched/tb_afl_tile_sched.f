rtl/pkg/afl_pkg.sv
rtl/if/afl_cfg_if.sv
rtl/if/afl_status_if.sv
rtl/if/afl_stream_if.sv
rtl/common/afl_skid.sv
rtl/common/afl_skid_chk.sv
rtl/sched/afl_sched_walk.sv
rtl/sched/afl_tile_sched.sv
rtl/sched/afl_tile_sched_chk.sv
rtl/sched/afl_sched_bind.sv
dv/unit/sched/tb_afl_tile_sched.sv
