rtl/pkg/afl_pkg.sv
rtl/common/fp16/afl_fp16_pkg.sv
rtl/common/color/afl_color_pkg.sv
rtl/if/afl_cfg_if.sv
rtl/if/afl_stream_if.sv
rtl/if/afl_wr_client_if.sv
rtl/if/afl_rd_client_if.sv
rtl/if/afl_tbl_wr_if.sv
rtl/if/afl_status_if.sv
rtl/common/afl_skid.sv
rtl/common/afl_delay.sv
rtl/common/afl_ram_pkg.sv
rtl/common/afl_ram_1r1w.sv
rtl/common/macros/afl_macro_1r1w_model.sv
rtl/common/macros/fakeregfile_32x46.sv
rtl/common/macros/fakeregfile_64x64.sv
rtl/common/macros/fakeregfile_128x64.sv
rtl/common/fp16/afl_fp16_from_u16.sv
rtl/common/afl_mul.sv
rtl/common/color/afl_mat34_fixed.sv
rtl/common/color/afl_mat34_float.sv
rtl/common/color/afl_lut_lane.sv
rtl/common/afl_ram_nr1w.sv
rtl/common/color/afl_lut_bank.sv
rtl/common/color/afl_lut_capture.sv
rtl/common/color/afl_lut_table.sv
rtl/common/fp16/afl_fp16_class.sv
rtl/common/fp16/afl_fp16_from_u1p16.sv
rtl/out_color/afl_out_pkg.sv
rtl/out_color/afl_out_ocsc0.sv
rtl/out_color/afl_out_oetf.sv
rtl/out_color/afl_out_ocsc1.sv
rtl/out_color/afl_out_quantize.sv
rtl/out_color/afl_out_dither.sv
rtl/out_color/afl_out_addr.sv
rtl/out_color/afl_out_chroma.sv
rtl/out_color/afl_out_pack.sv
rtl/out_color/afl_out_emit.sv
rtl/out_color/afl_out_clamp.sv
rtl/out_color/afl_out_color.sv
rtl/out_color/afl_out_color_chk.sv
rtl/out_color/afl_out_chroma_chk.sv
rtl/out_color/afl_out_color_bind.sv
