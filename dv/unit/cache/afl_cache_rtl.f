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
rtl/pkg/afl_pkg.sv
rtl/if/afl_cfg_if.sv
rtl/if/afl_stream_if.sv
rtl/if/afl_fill_if.sv
rtl/common/afl_ram_pkg.sv
rtl/common/afl_ram_sp.sv
rtl/common/afl_ram_1r1w.sv
rtl/common/afl_fifo.sv
rtl/common/afl_skid.sv
rtl/cache/afl_cache_pkg.sv
rtl/cache/afl_cache_addr.sv
rtl/cache/afl_cache_ways.sv
rtl/cache/afl_cache_tags.sv
rtl/cache/afl_cache_fill_req.sv
rtl/cache/afl_cache_latency_fifo.sv
rtl/cache/afl_cache_fill_buf.sv
rtl/cache/afl_cache_data.sv
rtl/cache/afl_src_cache.sv
