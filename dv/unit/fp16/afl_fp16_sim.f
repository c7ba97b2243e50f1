rtl/common/fp16/afl_fp16_pkg.sv
rtl/common/fp16/afl_fp16_class.sv
rtl/common/fp16/afl_fp16_from_u16.sv
rtl/common/fp16/afl_fp16_from_u1p16.sv
rtl/common/fp16/afl_fp16_to_u1p16.sv
rtl/common/fp16/afl_u1p16_mul.sv
rtl/common/fp16/afl_fp16_dot2.sv
dv/unit/fp16/afl_fp16_model_pkg.sv
