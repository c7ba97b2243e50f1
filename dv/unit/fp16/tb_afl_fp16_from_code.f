rtl/common/fp16/afl_fp16_from_code.sv
dv/unit/fp16/tb_afl_fp16_from_code.sv
