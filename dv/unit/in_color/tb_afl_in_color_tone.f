rtl/pkg/afl_pkg.sv
rtl/common/fp16/afl_fp16_pkg.sv
rtl/common/color/afl_color_pkg.sv
rtl/common/afl_ram_pkg.sv
rtl/common/afl_mul.sv
rtl/common/afl_ram_nr1w.sv
rtl/common/color/afl_lut_bank.sv
rtl/common/color/afl_lut_lane.sv
rtl/common/color/afl_quotient.sv
rtl/in_color/afl_in_color_tone_setup.sv
rtl/in_color/afl_in_color_tone.sv
-f dv/env/afl_env.f
-f dv/model/afl_model.f
dv/unit/in_color/tb_afl_in_color_tone.sv
