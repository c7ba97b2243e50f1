// Top-level testbench, small build
-f rtl/afl_vpp_small.f
-f rtl/afl_vpp_macros.f
-f rtl/afl_vpp_checkers.f
-f dv/tb/afl_tb.f
