rtl/pkg/afl_pkg.sv
rtl/common/color/afl_color_pkg.sv
rtl/out_color/afl_out_pkg.sv
rtl/out_color/afl_out_dither.sv
dv/unit/out_format/tb_afl_out_dither.sv
