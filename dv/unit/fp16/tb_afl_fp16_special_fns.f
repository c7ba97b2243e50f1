-f dv/unit/fp16/afl_fp16_sim.f
dv/unit/fp16/tb_afl_fp16_special_fns.sv
