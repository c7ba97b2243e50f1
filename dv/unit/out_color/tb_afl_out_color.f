-f dv/unit/out_color/afl_out_color_sim.f
dv/unit/out_color/tb_afl_out_color.sv
