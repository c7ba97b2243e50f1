-f dv/unit/common/afl_common_sim.f
dv/unit/common/tb_afl_ram_sp_size.sv
rtl/common/afl_ram_pkg.sv
dv/unit/common/tb_afl_ram_sp.sv
