rtl/pkg/afl_pkg.sv
rtl/frontend/afl_fe_pkg.sv
rtl/common/color/afl_color_pkg.sv
rtl/out_color/afl_out_pkg.sv
rtl/tnr/afl_tnr_pkg.sv
rtl/frontend/afl_fe_cfg_check.sv
dv/unit/out_color/tb_afl_out_cfg_check.sv
