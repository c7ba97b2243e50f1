rtl/common/macros/afl_macro_sp_model.sv
rtl/common/macros/afl_macro_1r1w_model.sv
rtl/common/macros/fakeram7_64x21.sv
rtl/common/macros/fakeram7_64x25.sv
rtl/common/macros/fakeram7_64x28.sv
rtl/common/macros/fakeram7_64x256.sv
rtl/common/macros/fakeram7_128x64.sv
rtl/common/macros/fakeram7_256x32.sv
rtl/common/macros/fakeram7_256x34.sv
rtl/common/macros/fakeram7_256x256.sv
rtl/common/macros/fakeram7_2048x39.sv
rtl/common/macros/fakeram_32x46.sv
rtl/common/macros/fakeram_64x20.sv
rtl/common/macros/fakeram_64x22.sv
rtl/common/macros/fakeram_256x64.sv
rtl/common/macros/fakeram_256x128.sv
rtl/common/macros/fakeram_512x8.sv
rtl/common/macros/fakeregfile_32x46.sv
rtl/common/macros/fakeregfile_64x64.sv
rtl/common/macros/fakeregfile_128x64.sv
rtl/common/afl_ram_pkg.sv
rtl/common/afl_ram_sp.sv
rtl/common/afl_ram_1r1w.sv
rtl/common/afl_fifo.sv
rtl/common/afl_skid.sv
rtl/common/afl_arb_rr.sv
rtl/common/afl_arb_wrr.sv
rtl/common/afl_onehot_enc.sv
rtl/common/afl_delay.sv
rtl/common/afl_delay_ram.sv
rtl/common/afl_mul.sv
rtl/common/afl_fifo_chk.sv
rtl/common/afl_skid_chk.sv
rtl/common/afl_arb_chk.sv
rtl/common/afl_arb_wrr_chk.sv
rtl/common/afl_ram_1r1w_chk.sv
rtl/common/afl_delay_ram_chk.sv
rtl/common/afl_common_bind.sv
