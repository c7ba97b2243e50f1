rtl/pkg/afl_pkg.sv
rtl/common/fp16/afl_fp16_pkg.sv
rtl/common/color/afl_color_pkg.sv
rtl/common/afl_mul.sv
rtl/common/color/afl_mat34_fixed.sv
rtl/common/color/afl_mat34_float.sv
-f dv/env/afl_env.f
-f dv/model/afl_model.f
dv/unit/in_color/tb_afl_mat34.sv
