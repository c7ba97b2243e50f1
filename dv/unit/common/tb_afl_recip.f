rtl/common/afl_recip_seed.sv
rtl/common/afl_recip.sv
dv/unit/common/tb_afl_recip.sv
