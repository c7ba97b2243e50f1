// Small build: 4 slots, 2 pixels per clock, 128-bit AXI
+define+AFL_BUILD_SMALL
-f rtl/afl_vpp_rtl.f
