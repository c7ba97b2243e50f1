// Large build: 8 slots, 4 pixels per clock, 256-bit AXI, TNR and mesh
-f rtl/afl_vpp_rtl.f
