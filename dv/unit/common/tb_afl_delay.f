-f dv/unit/common/afl_common_sim.f
dv/unit/common/tb_afl_delay.sv
