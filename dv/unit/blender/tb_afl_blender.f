rtl/pkg/afl_pkg.sv
rtl/if/afl_cfg_if.sv
rtl/if/afl_status_if.sv
rtl/if/afl_stream_if.sv
-f dv/unit/common/afl_common_sim.f
rtl/common/fp16/afl_fp16_pkg.sv
rtl/common/fp16/afl_fp16_from_u1p16.sv
rtl/common/fp16/afl_fp16_to_u1p16.sv
rtl/common/fp16/afl_u1p16_mul.sv
rtl/common/fp16/afl_fp16_dot2.sv
rtl/blender/afl_blender_pkg.sv
rtl/blender/afl_blender_lane.sv
rtl/blender/afl_blender_acc.sv
rtl/blender/afl_blender_drain.sv
rtl/blender/afl_blender.sv
rtl/blender/afl_blender_chk.sv
rtl/blender/afl_blender_bind.sv
dv/unit/fp16/afl_fp16_model_pkg.sv
dv/unit/blender/tb_afl_blender.sv
