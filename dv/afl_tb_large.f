// Top-level testbench, large build
-f rtl/afl_vpp_large.f
-f rtl/afl_vpp_macros.f
-f rtl/afl_vpp_checkers.f
-f dv/tb/afl_tb.f
