-f dv/unit/srcpath/afl_srcpath_sim.f
dv/unit/srcpath/tb_afl_srcpath.sv
