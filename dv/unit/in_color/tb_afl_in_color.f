rtl/pkg/afl_pkg.sv
rtl/if/afl_cfg_if.sv
rtl/if/afl_status_if.sv
rtl/if/afl_stream_if.sv
rtl/if/afl_tbl_wr_if.sv
-f dv/unit/common/afl_common_sim.f
rtl/common/fp16/afl_fp16_pkg.sv
rtl/common/color/afl_color_pkg.sv
rtl/common/fp16/afl_fp16_from_code.sv
rtl/common/color/afl_mat34_fixed.sv
rtl/common/color/afl_mat34_float.sv
rtl/common/color/afl_lut_lane.sv
rtl/common/afl_ram_nr1w.sv
rtl/common/color/afl_lut_bank.sv
rtl/common/color/afl_lut_capture.sv
rtl/common/color/afl_lut_table.sv
rtl/common/color/afl_quotient.sv
rtl/in_color/afl_in_color_delay.sv
rtl/in_color/afl_in_color_stage.sv
rtl/in_color/afl_in_color_curves.sv
rtl/in_color/afl_in_color_tone.sv
rtl/in_color/afl_in_color_tone_setup.sv
rtl/in_color/afl_in_color.sv
rtl/in_color/afl_in_color_chk.sv
rtl/in_color/afl_in_color_bind.sv
dv/unit/fp16/afl_fp16_model_pkg.sv
-f dv/env/afl_env.f
-f dv/model/afl_model.f
dv/unit/in_color/afl_in_color_tb_pkg.sv
dv/unit/in_color/tb_afl_in_color.sv
