rtl/pkg/afl_pkg.sv
dv/unit/pkg/tb_afl_desc_layout.sv
