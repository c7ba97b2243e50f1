rtl/pkg/afl_pkg.sv
rtl/common/fp16/afl_fp16_pkg.sv
rtl/common/color/afl_color_pkg.sv
rtl/out_color/afl_out_pkg.sv
rtl/common/fp16/afl_fp16_class.sv
rtl/out_color/afl_out_quantize.sv
dv/unit/out_format/tb_afl_out_quantize.sv
