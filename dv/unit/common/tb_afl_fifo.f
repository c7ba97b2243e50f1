-f dv/unit/common/afl_common_sim.f
dv/unit/common/tb_afl_fifo_size.sv
dv/unit/common/tb_afl_fifo.sv
