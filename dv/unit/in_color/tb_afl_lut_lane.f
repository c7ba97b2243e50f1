rtl/pkg/afl_pkg.sv
rtl/common/fp16/afl_fp16_pkg.sv
rtl/common/color/afl_color_pkg.sv
rtl/common/afl_ram_pkg.sv
rtl/common/afl_ram_1r1w.sv
rtl/common/macros/afl_macro_1r1w_model.sv
rtl/common/macros/fakeregfile_32x46.sv
rtl/common/macros/fakeregfile_64x64.sv
rtl/common/macros/fakeregfile_128x64.sv
rtl/common/afl_mul.sv
rtl/common/color/afl_lut_lane.sv
rtl/common/afl_ram_nr1w.sv
rtl/common/color/afl_lut_bank.sv
-f dv/env/afl_env.f
-f dv/model/afl_model.f
dv/unit/in_color/afl_in_color_tb_pkg.sv
dv/unit/in_color/tb_afl_lut_lane.sv
